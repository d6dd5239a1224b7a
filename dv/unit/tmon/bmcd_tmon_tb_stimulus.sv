// Monitor bench bursts and slot streams

// One planned burst and the signal the terminal sends
class bmcd_tmon_burst;
  int slot;
  int rate;
  int kind;
  int length;
  int terminal;
  int frame;
  int start;
  int time_slot;
  bit [BMCD_DESC_FLAGS_W-1:0] flags;
  longint origin;

  // Terminal signal, timing offset in symbols and frequency in cycles per symbol
  real timing_offset;
  real level;
  real phase;
  real frequency;

  // Outcome the test states for this burst, -1 when only the model decides, -2 for no beat
  int expect_cause;
  int expect_outside;
  longint expect_cycle;

  // Beat seen from the DUT
  bmcd_mon_meas seen;

  function new();
    flags = '0;
    timing_offset = 0.0;
    level = 0.0;
    phase = 0.0;
    frequency = 0.0;
    expect_cause = -1;
    expect_outside = -1;
    expect_cycle = -1;
    seen = null;
  endfunction

  function bit [BMCD_DESC_W-1:0] desc();
    bit [BMCD_DESC_W-1:0] value;
    value = '0;
    value[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = BMCD_TYPE_W'(kind);
    value[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = BMCD_RATE_W'(rate);
    value[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = BMCD_MOD_QPSK;
    value[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = BMCD_LEN_W'(length);
    value[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = BMCD_TERMINAL_W'(terminal);
    value[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = BMCD_SLOT_W'(slot);
    value[BMCD_DESC_TS_LSB+:BMCD_TS_W] = BMCD_TS_W'(time_slot);
    value[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = BMCD_FRAME_W'(frame);
    value[BMCD_DESC_START_LSB+:BMCD_TICK_W] = BMCD_TICK_W'(start);
    value[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W] = flags;
    return value;
  endfunction

  function int key();
    return (frame << 11) | (slot << 5) | time_slot;
  endfunction

  // Symbol k as +1 or -1, pattern then the unique word of an acquisition burst
  function int symbol(int k);
    int pattern;
    pattern = (kind == BMCD_TYPE_ACQ) ? length - 32 : length;
    if (k < pattern) return (k % 2 == 0) ? 1 : -1;
    return bmcd_mon_context::UNIQUE_WORD[k-pattern] ? -1 : 1;
  endfunction

  function string describe();
    return $sformatf(
        "slot %0d ts %0d frame %0d rate %0d type %0d len %0d offset %0.4f level %0.1f flags %b freq %g",
        slot,
        time_slot,
        frame,
        rate,
        kind,
        length,
        timing_offset,
        level,
        flags,
        frequency
    );
  endfunction
endclass

// Matched-filter output of one slot at two samples per symbol
class bmcd_tmon_stream;
  static int PULSE_SPAN = 12;
  static int PAD = 16;
  static real PI = 3.14159265358979323846;

  int slot;
  int rate;
  longint first_tick;
  int count;
  real noise_rms;
  bmcd_tmon_burst bursts[$];

  // Samples and the bursts whose marker goes before each index
  int sample_i[];
  int sample_q[];
  bmcd_tmon_burst markers[int];

  function new(int slot, int rate);
    this.slot = slot;
    this.rate = rate;
    noise_rms = 0.0;
  endfunction

  function int step();
    return 1 << rate;
  endfunction

  function longint tick_of(int index);
    return first_tick + longint'(index) * step();
  endfunction

  // Transmit pulse at t symbols from its centre
  static function real pulse(real t);
    if (t > PULSE_SPAN || t < -PULSE_SPAN) return 0.0;
    return bmcd_pulse_math::rrc(t, 0.25) * bmcd_pulse_math::kaiser(t, PULSE_SPAN, 5.0);
  endfunction

  static function real matched_tap(int index);
    return real'(bmcd_rrc_coef(index)) / 32768.0;
  endfunction

  // Peak of transmit pulse through the matched filter, at two samples per symbol
  static function real chain_peak();
    real sum;
    sum = 0.0;
    for (int n = -BMCD_RRC_SPAN * 2; n <= BMCD_RRC_SPAN * 2; n++)
    sum += pulse(n / 2.0) * matched_tap(n + 2 * BMCD_RRC_SPAN);
    return sum;
  endfunction

  static function real pulse_energy();
    real sum;
    sum = 0.0;
    for (int n = -2 * PULSE_SPAN; n <= 2 * PULSE_SPAN; n++) sum += pulse(n / 2.0) ** 2;
    return sum;
  endfunction

  // Complex noise RMS at the filter input for a level and Es/N0
  static function real noise_for(real level, real esn0_db);
    real amplitude;
    amplitude = level / chain_peak();
    return amplitude * $sqrt(pulse_energy() / (10.0 ** (esn0_db / 10.0)));
  endfunction

  static function real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  static function int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Build the samples from the first marker to past the last close
  function void build();
    real input_re[];
    real input_im[];
    int quantized_i[];
    int quantized_q[];
    int total;
    longint last_tick;
    longint accumulator_i;
    longint accumulator_q;
    int coefficient;
    bursts.sort(b) with (b.origin);
    first_tick = bursts[0].origin - 16 * step();
    last_tick = bursts[$].origin + longint'(2 * bursts[$].length + 48) * step();
    count = int'((last_tick - first_tick) / step());
    total = count + 2 * PAD;
    input_re = new[total];
    input_im = new[total];
    foreach (input_re[i]) begin
      input_re[i] = noise_rms / $sqrt(2.0) * gaussian();
      input_im[i] = noise_rms / $sqrt(2.0) * gaussian();
    end
    foreach (bursts[b]) add_burst(bursts[b], input_re, input_im);

    // Quantize to the lane samples, then the 16-bit matched filter
    quantized_i = new[total];
    quantized_q = new[total];
    foreach (input_re[i]) begin
      quantized_i[i] = sat16(longint'($floor(input_re[i] + 0.5)));
      quantized_q[i] = sat16(longint'($floor(input_im[i] + 0.5)));
    end
    sample_i = new[count];
    sample_q = new[count];
    for (int i = 0; i < count; i++) begin
      accumulator_i = 0;
      accumulator_q = 0;
      for (int k = 0; k < BMCD_RRC_TAPS; k++) begin
        coefficient = int'(bmcd_rrc_coef(k));
        accumulator_i += longint'(coefficient) * quantized_i[i+PAD+BMCD_RRC_DELAY-k];
        accumulator_q += longint'(coefficient) * quantized_q[i+PAD+BMCD_RRC_DELAY-k];
      end
      sample_i[i] = sat16((accumulator_i + 16384) >>> 15);
      sample_q[i] = sat16((accumulator_q + 16384) >>> 15);
    end

    // Markers lead the first on-time sample by 8 symbols
    foreach (bursts[b]) markers[int'((bursts[b].origin-first_tick)/step())-16] = bursts[b];
  endfunction

  // Add one burst at its offset, carrier phase and frequency
  function void add_burst(bmcd_tmon_burst burst, ref real input_re[], ref real input_im[]);
    real amplitude;
    real table_value[];
    int  first;
    int  last;
    int  base;
    int  index;
    real angle;
    if (burst.level == 0.0) return;
    amplitude = burst.level / chain_peak();
    base = int'((burst.origin - first_tick) / step()) + PAD;

    // Pulse at n half symbols from a symbol slot, shifted by the offset
    first = int'($floor(2.0 * (burst.timing_offset - PULSE_SPAN)));
    last = int'($ceil(2.0 * (burst.timing_offset + PULSE_SPAN)));
    table_value = new[last - first + 1];
    foreach (table_value[n]) table_value[n] = pulse((n + first) / 2.0 - burst.timing_offset);

    for (int k = 0; k < burst.length; k++) begin
      for (int n = first; n <= last; n++) begin
        index = base + 2 * k + n;
        if (index < 0 || index >= input_re.size()) continue;
        angle = burst.phase + 2.0 * PI * burst.frequency * (2 * k + n) / 2.0;
        input_re[index] += amplitude * burst.symbol(k) * table_value[n-first] * $cos(angle);
        input_im[index] += amplitude * burst.symbol(k) * table_value[n-first] * $sin(angle);
      end
    end
  endfunction
endclass
