// Build A burst models

// One preamble data burst as planned and as sent
class bmcd_pre_burst;
  static int PREAMBLE = 24;
  static int HEADER = 56;
  static int UNIQUE_WORD[32] = '{
      0, 3, 1, 0, 0, 2, 0, 0, 0, 3, 1, 2, 3, 0, 3, 2,
      1, 2, 1, 3, 0, 3, 1, 3, 0, 1, 0, 0, 0, 1, 2, 3
  };

  int slot;
  int time_slot;
  int frame;
  int rate;
  int modulation;
  int length;
  int terminal;
  int start_tick;
  real offset;
  real frequency_ratio;

  // Data symbols (point c at c / M turn) and Gray bits, entry 0 is the reference
  int data[];
  int bits[];
  bmcd_burst wave;

  // Score of its records
  int records;
  int symbols;
  int symbol_errors;
  int bit_errors;
  int esn0;
  int first_wrong;
  int last_wrong;

  function new(int slot, int time_slot, int frame, int rate, int modulation, int length,
               int terminal);
    this.slot = slot;
    this.time_slot = time_slot;
    this.frame = frame;
    this.rate = rate;
    this.modulation = modulation;
    this.length = length;
    this.terminal = terminal;
    offset = 0.0;
    frequency_ratio = 0.0;
    records = 0;
    symbols = 0;
    symbol_errors = 0;
    bit_errors = 0;
    esn0 = -1;
    first_wrong = -1;
    last_wrong = -1;
  endfunction

  function int points();
    return (modulation == BMCD_MOD_8PSK) ? 8 : 4;
  endfunction

  function int bits_per_symbol();
    return (modulation == BMCD_MOD_8PSK) ? 3 : 2;
  endfunction

  function bit [31:0] entry();
    return 32'(BMCD_TYPE_DATA) | (32'(rate) << BMCD_PLAN_RATE_LSB) |
        (32'(modulation) << BMCD_PLAN_MOD_LSB) | (32'(length - 1) << BMCD_PLAN_LEN_LSB) |
        (32'(terminal) << BMCD_PLAN_TERMINAL_LSB);
  endfunction

  // Draw the data and build the waveform; the wave counts in eighths of a turn
  function void build(real amplitude, longint origin_tick);
    int m;
    int period;
    bmcd_terminal source;
    m = points();
    data = new[length];
    bits = new[length];
    data[0] = $urandom % m;
    bits[0] = 0;
    for (int k = 1; k < length; k++) begin
      bits[k] = $urandom % m;
      data[k] = (data[k-1] + bmcd_burst::gray_to_binary(bits[k])) % m;
    end

    period = bmcd_burst::symbol_cycles(rate);
    source = new(terminal);
    source.amplitude = amplitude;
    source.timing_offset = offset;
    source.frequency_offset = frequency_ratio * 327.68e6 / period;
    wave = source.make_burst(slot, rate, BMCD_MOD_8PSK, BMCD_TYPE_DATA, HEADER + length, 0,
                             int'(origin_tick), 0);
    wave.symbols = new[HEADER + length];
    wave.bits = new[HEADER + length];

    // Preamble, unique word, data
    for (int k = 0; k < PREAMBLE; k++) wave.symbols[k] = (k % 2) ? 4 : 0;
    for (int i = 0; i < 32; i++) wave.symbols[PREAMBLE+i] = 2 * UNIQUE_WORD[i] + 1;
    for (int i = 0; i < length; i++) wave.symbols[HEADER+i] = (m == 8) ? data[i] : 2 * data[i];
  endfunction

  function string key();
    return $sformatf("%0d/%0d/%0d", frame, time_slot, slot);
  endfunction

  function string describe();
    return $sformatf(
        "burst %s rate %0d mod %0d len %0d terminal %0d offset %0.2f freq %0.5f",
        key(),
        rate,
        modulation,
        length,
        terminal,
        offset,
        frequency_ratio
    );
  endfunction
endclass

// Differentially encoded M-PSK symbol error rate with coherent detection
class bmcd_de_theory;
  // Craig's integral for the symbol error rate of coherent M-PSK
  static function real coherent(int points, real esn0);
    real pi;
    real span;
    real theta;
    real total;
    int steps;
    pi = 3.14159265358979323846;
    steps = 4000;
    span = pi - pi / points;
    total = 0.0;
    for (int i = 0; i < steps; i++) begin
      theta = (i + 0.5) * span / steps;
      total += $exp(-esn0 * ($sin(pi / points) ** 2) / ($sin(theta) ** 2));
    end
    return total * span / steps / pi;
  endfunction

  static function real ser(int points, real esn0_db);
    real single;
    single = coherent(points, 10.0 ** (esn0_db / 10.0));
    return 2.0 * single - single * single;
  endfunction

  // Es/N0 at which theory gives the rate
  static function real equivalent(int points, real rate);
    real low;
    real high;
    real middle;
    low = -5.0;
    high = 30.0;
    middle = 0.0;
    for (int i = 0; i < 60; i++) begin
      middle = 0.5 * (low + high);
      if (ser(points, middle) > rate) low = middle;
      else high = middle;
    end
    return middle;
  endfunction
endclass
