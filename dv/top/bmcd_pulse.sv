// Transmit pulse tables

// Pulse shape
class bmcd_pulse_math;
  static function real rrc(real t, real rolloff);
    real pi;
    real corner;
    real angle;
    pi = 3.14159265358979323846;
    corner = 1.0 / (4.0 * rolloff);
    if (t > -1e-9 && t < 1e-9) return 1.0 - rolloff + 4.0 * rolloff / pi;
    if (near(t, corner) || near(t, -corner)) begin
      angle = pi / (4.0 * rolloff);
      return rolloff / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / pi) * $sin(
          angle
      ) + (1.0 - 2.0 / pi) * $cos(
          angle
      ));
    end
    return ($sin(
        pi * t * (1.0 - rolloff)
    ) + 4.0 * rolloff * t * $cos(
        pi * t * (1.0 + rolloff)
    )) / (pi * t * (1.0 - (4.0 * rolloff * t) ** 2));
  endfunction

  static function bit near(real a, real b);
    return (a - b) > -1e-9 && (a - b) < 1e-9;
  endfunction

  // Continuous Kaiser window over |t| <= span
  static function real kaiser(real t, real span, real beta);
    real ratio;
    ratio = t / span;
    if (ratio > 1.0 || ratio < -1.0) return 0.0;
    return bessel_i0(beta * $sqrt(1.0 - ratio * ratio)) / bessel_i0(beta);
  endfunction

  static function real bessel_i0(real x);
    real term;
    real sum;
    term = 1.0;
    sum  = 1.0;
    for (int k = 1; k < 60; k++) begin
      term = term * (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    end
    return sum;
  endfunction
endclass

// One root-raised-cosine pulse at one fraction of a cycle, sampled at the beam rate
class bmcd_pulse;
  int period;
  int span;
  real fraction;
  real taps[];

  // Tap i is the pulse at beam offset d = i - span * period from the integer centre
  function new(int period, int span, real fraction, real rolloff, real window_beta);
    real t;
    real energy;
    real scale;
    this.period = period;
    this.span = span;
    this.fraction = fraction;
    taps = new[2 * span * period + 1];
    energy = 0.0;
    for (int i = 0; i < taps.size(); i++) begin
      t = (i - span * period - fraction) / period;
      taps[i] = bmcd_pulse_math::rrc(t, rolloff) * bmcd_pulse_math::kaiser(t, span, window_beta);
      energy += taps[i] * taps[i];
    end

    // Scale to an energy of one period, so unit symbols give a mean power of 1
    scale = $sqrt(period / energy);
    foreach (taps[i]) taps[i] *= scale;
  endfunction
endclass

// Pulses by rate and fraction, built on first use
class bmcd_pulse_bank;
  static int PHASES = 256;
  int span;
  real rolloff;
  real window_beta;
  bmcd_pulse pulses[int];

  function new(int span = 12, real rolloff = 0.25, real window_beta = 5.0);
    this.span = span;
    this.rolloff = rolloff;
    this.window_beta = window_beta;
  endfunction

  // Fraction is quantized to 1/PHASES of a cycle, phase is 0..PHASES-1
  function bmcd_pulse get(int period, int phase);
    int key;
    key = period * PHASES + phase;
    if (!pulses.exists(key))
      pulses[key] = new(period, span, real'(phase) / PHASES, rolloff, window_beta);
    return pulses[key];
  endfunction
endclass
