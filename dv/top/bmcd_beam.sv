// Beam and ADC model

class bmcd_beam;
  longint now;
  real noise_rms;
  bmcd_pulse_bank bank;
  bmcd_burst pending[$];
  bmcd_burst active[$];
  bmcd_burst sent[$];
  real mixer_re[BMCD_SLOTS];
  real mixer_im[BMCD_SLOTS];
  longint samples;
  longint clipped;
  real power;
  real last_re;
  real last_im;

  function new(longint origin = 0, real noise_rms = 0.0, int span = 12, real window_beta = 5.0);
    real angle;
    now = origin;
    this.noise_rms = noise_rms;
    bank = new(span, 0.25, window_beta);
    for (int k = 0; k < BMCD_SLOTS; k++) begin
      angle = 2.0 * 3.14159265358979323846 * k / BMCD_SLOTS;
      mixer_re[k] = $cos(angle);
      mixer_im[k] = $sin(angle);
    end
    samples = 0;
    clipped = 0;
    power   = 0.0;
  endfunction

  // Queue a burst in order of its first beam sample
  function void add(bmcd_burst burst);
    int position;
    burst.prepare(bank);
    if (burst.first_cycle < now)
      $fatal(1, "beam: burst starts at cycle %0d, beam is at %0d", burst.first_cycle, now);
    position = pending.size();
    while (position > 0 && pending[position-1].first_cycle > burst.first_cycle) position--;
    pending.insert(position, burst);
    sent.push_back(burst);
  endfunction

  // One standard normal value pair
  function void gaussian(output real a, output real b);
    real u1;
    real u2;
    real radius;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    a = radius * $cos(2.0 * 3.14159265358979323846 * u2);
    b = radius * $sin(2.0 * 3.14159265358979323846 * u2);
  endfunction

  static function int adc(real value, ref longint clipped);
    int level;
    level = int'($floor(value + 0.5));
    if (level > 511) begin
      clipped++;
      return 511;
    end
    if (level < -512) begin
      clipped++;
      return -512;
    end
    return level;
  endfunction

  // Next ADC sample, one per cycle
  function void next(output int adc_i, output int adc_q);
    real sum_re;
    real sum_im;
    real part_re;
    real part_im;
    real noise_i;
    real noise_q;
    int  index;
    int  keep;

    // Start bursts whose first sample is due
    while (pending.size() > 0 && pending[0].first_cycle <= now)
    active.push_back(pending.pop_front());

    // Sum every active burst mixed to its slot
    sum_re = 0.0;
    sum_im = 0.0;
    keep   = 0;
    foreach (active[a]) begin
      active[a].sample(now, part_re, part_im);
      index = int'(((longint'(active[a].slot) * (now % BMCD_SLOTS)) % BMCD_SLOTS + BMCD_SLOTS) %
                   BMCD_SLOTS);
      sum_re += part_re * mixer_re[index] - part_im * mixer_im[index];
      sum_im += part_re * mixer_im[index] + part_im * mixer_re[index];
    end

    // Drop bursts that have ended, with their voices
    for (int a = 0; a < active.size(); a++)
    if (active[a].last_cycle > now) begin
      active[keep] = active[a];
      keep++;
    end else active[a].voice = null;
    while (active.size() > keep) void'(active.pop_back());

    // Add noise and quantize
    if (noise_rms > 0.0) begin
      gaussian(noise_i, noise_q);
      sum_re += noise_i * noise_rms / $sqrt(2.0);
      sum_im += noise_q * noise_rms / $sqrt(2.0);
    end
    last_re = sum_re;
    last_im = sum_im;
    power += sum_re * sum_re + sum_im * sum_im;
    samples++;
    adc_i = adc(sum_re, clipped);
    adc_q = adc(sum_im, clipped);
    now++;
  endfunction

  // AXI4-Stream word, I in 9:0 and Q in 25:16
  function bit [31:0] next_word();
    int adc_i;
    int adc_q;
    next(adc_i, adc_q);
    return {6'd0, 10'(adc_q), 6'd0, 10'(adc_i)};
  endfunction

  function void clear_statistics();
    samples = 0;
    clipped = 0;
    power   = 0.0;
  endfunction

  function real rms();
    return (samples > 0) ? $sqrt(power / samples) : 0.0;
  endfunction
endclass
