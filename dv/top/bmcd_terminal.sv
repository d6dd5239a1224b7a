// Terminal and burst models

// One transmitted burst and its symbols
class bmcd_burst;
  // Bit i of the unique word is symbol i, a set bit sends the point M / 2
  static bit [31:0] UNIQUE_WORD = 32'h2D766F08;
  // Build A unique word, symbol u at (2 u + 1) / 8 turn
  static int PREAMBLE_WORD[32] = '{
      0, 3, 1, 0, 0, 2, 0, 0, 0, 3, 1, 2, 3, 0, 3, 2,
      1, 2, 1, 3, 0, 3, 1, 3, 0, 1, 0, 0, 0, 1, 2, 3
  };

  int slot;
  int rate;
  int modulation;
  int kind;
  int length;
  int terminal;
  int frame;
  int start;
  int frame_ticks;
  real timing_offset;
  real frequency_offset;
  real carrier_phase;
  real amplitude;
  bit [31:0] unique_word;
  // Preamble and unique-word symbols ahead of the data, 0 or 56
  int header;

  // Sent symbols, point c stands for c / M turn, or c / 8 turn in a burst with a header
  int symbols[];
  // Gray bits of the differential symbol, entry 0 unused
  int bits[];

  // Placement on the beam, filled by prepare()
  int period;
  longint base;
  longint first_cycle;
  longint last_cycle;
  bmcd_pulse pulse;
  real symbol_re[];
  real symbol_im[];
  real step_re;
  real step_im;
  real carrier_re;
  real carrier_im;
  // Fixed-size copy for the beam sum, made at the first sample
  bmcd_voice voice;

  function new();
    slot = 0;
    rate = BMCD_RATE_4096;
    modulation = BMCD_MOD_QPSK;
    kind = BMCD_TYPE_DATA;
    length = 64;
    terminal = 0;
    frame = 0;
    start = 0;
    frame_ticks = 0;
    timing_offset = 0.0;
    frequency_offset = 0.0;
    carrier_phase = 0.0;
    amplitude = 16.0;
    unique_word = UNIQUE_WORD;
    header = 0;
  endfunction

  // Points per turn of the sent symbols
  function int symbol_points();
    return (header > 0) ? 8 : points();
  endfunction

  function int points();
    return (modulation == BMCD_MOD_8PSK) ? 8 : 4;
  endfunction

  function int bits_per_symbol();
    return (modulation == BMCD_MOD_8PSK) ? 3 : 2;
  endfunction

  static function int symbol_cycles(int rate);
    return BMCD_UNIT_CYCLES >> (2 - rate);
  endfunction

  // Tick of the burst start counted from the beam origin
  function longint start_tick();
    return longint'(frame) * frame_ticks + start;
  endfunction

  // Ideal pulse centre of symbol j in beam cycles, before the terminal offset
  function real ideal_centre(int j);
    return real'(BMCD_TICK_CYCLES * start_tick()) + real'(j) * symbol_cycles(rate) - 0.5;
  endfunction

  // Draw the symbols for the burst type
  function void fill();
    int m;
    int n;
    int pattern;
    m = points();
    symbols = new[header + length];
    bits = new[length];
    if (kind == BMCD_TYPE_DATA) begin
      symbols[header] = $urandom % m;
      bits[0] = 0;
      for (int k = 1; k < length; k++) begin
        bits[k] = $urandom % m;
        n = gray_to_binary(bits[k]);
        symbols[header+k] = (symbols[header+k-1] + n) % m;
      end

      // Preamble of alternating points and the unique word, data moved to eighths
      if (header > 0) begin
        for (int k = 0; k < PREAMBLE_HEADER - 32; k++) symbols[k] = (k % 2) ? 4 : 0;
        for (int i = 0; i < 32; i++) symbols[PREAMBLE_HEADER-32+i] = 2 * PREAMBLE_WORD[i] + 1;
        for (int k = 0; k < length; k++) symbols[header+k] *= 8 / m;
      end
    end else begin
      pattern = (kind == BMCD_TYPE_ACQ) ? length - 32 : length;
      if (pattern < 0) $fatal(1, "terminal: acquisition burst of %0d symbols", length);
      for (int k = 0; k < length; k++) begin
        if (k < pattern) symbols[k] = (k % 2) ? m / 2 : 0;
        else symbols[k] = unique_word[k-pattern] ? m / 2 : 0;
        bits[k] = 0;
      end
    end
  endfunction

  static function int gray_to_binary(int g);
    int value;
    value = g;
    for (int shift = 1; shift < 8; shift <<= 1) value ^= value >> shift;
    return value;
  endfunction

  // Fix the beam position, the pulse and the mixer of the burst
  function void prepare(bmcd_pulse_bank bank);
    real centre;
    real fraction;
    int  phase;
    real angle;
    real pi;
    pi = 3.14159265358979323846;
    period = symbol_cycles(rate);
    if (symbols.size() != header + length) fill();

    // Split the first pulse centre into a whole cycle and a quantized fraction
    centre = ideal_centre(0) + timing_offset * period;
    base = longint'($floor(centre));
    fraction = centre - base;
    phase = int'($floor(fraction * bmcd_pulse_bank::PHASES + 0.5));
    if (phase == bmcd_pulse_bank::PHASES) begin
      phase = 0;
      base++;
    end
    pulse = bank.get(period, phase);
    first_cycle = base - longint'(bank.span) * period;
    last_cycle = base + longint'(header + length - 1) * period + longint'(bank.span) * period;

    symbol_re = new[header + length];
    symbol_im = new[header + length];
    foreach (symbols[k]) begin
      angle = 2.0 * pi * symbols[k] / symbol_points();
      symbol_re[k] = $cos(angle);
      symbol_im[k] = $sin(angle);
    end

    // Carrier phase is referred to the first pulse centre
    angle = 2.0 * pi * frequency_offset / 327.68e6;
    step_re = $cos(angle);
    step_im = $sin(angle);
    angle = carrier_phase + angle * (first_cycle - centre);
    carrier_re = amplitude * $cos(angle);
    carrier_im = amplitude * $sin(angle);
  endfunction

  // Complex baseband at beam cycle m before the slot mixer, advances the carrier
  function void sample (longint m, output real out_re, output real out_im);
    longint relative;
    int first;
    int last;
    int reach;
    int index;
    real sum_re;
    real sum_im;
    real next_re;
    relative = m - base;
    reach = pulse.span * period;
    index = int'(relative) + reach;
    first = (relative - reach <= 0) ? 0 : int'((relative - reach + period - 1) / period);
    last = (relative + reach) / period;
    if (last > header + length - 1) last = header + length - 1;
    index -= first * period;
    if (voice == null) voice = new(pulse, symbol_re, symbol_im);
    voice.accumulate(index, first, last, period, sum_re, sum_im);
    out_re = sum_re * carrier_re - sum_im * carrier_im;
    out_im = sum_re * carrier_im + sum_im * carrier_re;
    next_re = carrier_re * step_re - carrier_im * step_im;
    carrier_im = carrier_re * step_im + carrier_im * step_re;
    carrier_re = next_re;
  endfunction

  function string describe();
    return $sformatf(
        "slot %0d rate %0d mod %0d type %0d len %0d terminal %0d frame %0d start %0d offset %0.4f",
        slot,
        rate,
        modulation,
        kind,
        length,
        terminal,
        frame,
        start,
        timing_offset
    );
  endfunction
endclass

// A terminal with its own clock, carrier and level
class bmcd_terminal;
  int  number;
  real timing_offset;
  real frequency_offset;
  real amplitude;

  function new(int number = 0);
    this.number = number;
    timing_offset = 0.0;
    frequency_offset = 0.0;
    amplitude = 16.0;
  endfunction

  // RMS amplitude that gives a wanted Es/N0 against a complex noise RMS per beam sample
  static function real amplitude_for(real esn0_db, int rate, real noise_rms);
    return noise_rms * $sqrt(10.0 ** (esn0_db / 10.0) / bmcd_burst::symbol_cycles(rate));
  endfunction

  function bmcd_burst make_burst(int slot, int rate, int modulation, int kind, int length,
                                 int frame, int start, int frame_ticks);
    bmcd_burst burst;
    burst = new();
    burst.slot = slot;
    burst.rate = rate;
    burst.modulation = modulation;
    burst.kind = kind;
    burst.length = length;
    burst.terminal = number;
    burst.frame = frame;
    burst.start = start;
    burst.frame_ticks = frame_ticks;
    burst.timing_offset = timing_offset;
    burst.frequency_offset = frequency_offset;
    burst.carrier_phase = 2.0 * 3.14159265358979323846 * ($urandom % 65536) / 65536.0;
    burst.amplitude = amplitude;
    return burst;
  endfunction
endclass
