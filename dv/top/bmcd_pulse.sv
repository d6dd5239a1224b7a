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

// Largest pulse and burst that a voice holds, at the beam's span of 12 symbols
localparam int VOICE_TAPS = 2 * 12 * BMCD_UNIT_CYCLES + 1;
localparam int VOICE_SYMBOLS = PREAMBLE_HEADER + (1 << BMCD_PLAN_LEN_W);

// Pulse taps and symbols of one burst while it is on the beam, in fixed arrays. Verilator keeps a
// dynamic array in a deque and copies a class handle on every access through it, which made the
// beam sum the slowest part of the testbench. The products and their order are unchanged, so the
// samples are too.
class bmcd_voice;
  real taps[VOICE_TAPS];
  real symbol_re[VOICE_SYMBOLS];
  real symbol_im[VOICE_SYMBOLS];

  function new(bmcd_pulse pulse, real re[], real im[]);
    if (pulse.taps.size() > VOICE_TAPS || re.size() > VOICE_SYMBOLS)
      $fatal(1, "voice: %0d taps and %0d symbols do not fit", pulse.taps.size(), re.size());
    foreach (pulse.taps[i]) taps[i] = pulse.taps[i];
    foreach (re[k]) begin
      symbol_re[k] = re[k];
      symbol_im[k] = im[k];
    end
  endfunction

  // Sum symbols first to last, starting at tap index and stepping back one period per symbol
  function void accumulate(int index, int first, int last, int period, output real sum_re,
                           output real sum_im);
    real tap;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int j = first; j <= last; j++) begin
      tap = taps[index];
      sum_re += tap * symbol_re[j];
      sum_im += tap * symbol_im[j];
      index -= period;
    end
  endfunction
endclass
