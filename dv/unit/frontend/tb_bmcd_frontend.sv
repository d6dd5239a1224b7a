// Channelizer front-end testbench

interface bmcd_beam_if (
    input logic clk
);
  logic        rst_n;
  logic        s_beam_tvalid;
  logic [31:0] s_beam_tdata;
  logic        tick_last;
  logic [25:0] tick_tag;
endinterface

interface bmcd_bins_if (
    input logic clk
);
  logic        m_valid;
  logic        m_first;
  logic [ 5:0] m_bin_a;
  logic [35:0] m_data_a;
  logic [ 5:0] m_bin_b;
  logic [35:0] m_data_b;
  logic [25:0] m_tag;
  logic        m_saturated;
  logic        m_coef_error;
endinterface

package bmcd_frontend_tb_pkg;

  import bmcd_model_pkg::*;

  localparam int POINTS = 64;
  localparam int PAIRS = 32;
  localparam real PI = 3.14159265358979323846;
  localparam int SAMPLES_PER_SYMBOL = 80;
  localparam int TX_SPAN = 24;
  localparam int RX_SPAN = 24;
  localparam real ROLLOFF = 0.25;
  localparam int MAX_CARRIERS = 3;

  function automatic real bessel_i0(real x);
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

  // Root-raised-cosine at t symbols from the centre
  function automatic real rrc(real t);
    real a;
    a = ROLLOFF;
    if (t == 0.0) return 1.0 - a + 4.0 * a / PI;
    if ((1.0 - (4.0 * a * t) ** 2) < 1.0e-9 && (1.0 - (4.0 * a * t) ** 2) > -1.0e-9)
      return a / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / PI) * $sin(
          PI / (4.0 * a)
      ) + (1.0 - 2.0 / PI) * $cos(
          PI / (4.0 * a)
      ));
    return ($sin(
        PI * t * (1.0 - a)
    ) + 4.0 * a * t * $cos(
        PI * t * (1.0 + a)
    )) / (PI * t * (1.0 - (4.0 * a * t) ** 2));
  endfunction

  // Kaiser-windowed RRC over +-span symbols, unit energy per symbol
  function automatic void rrc_taps(int per_symbol, int span, real beta, ref real taps[$]);
    real energy;
    int  half;
    half = span * per_symbol;
    taps.delete();
    energy = 0.0;
    for (int n = -half; n <= half; n++) begin
      taps.push_back(rrc(real'(n) / per_symbol) * bessel_i0(
                     beta * $sqrt(1.0 - (real'(n) / half) ** 2)) / bessel_i0(beta));
      energy += taps[$] ** 2;
    end
    foreach (taps[i]) taps[i] = taps[i] * $sqrt(per_symbol / energy);
  endfunction

  // RRC-shaped QPSK carriers centred on slots
  class carrier_source;
    int slots[$];
    real amplitude;
    real phase[$];
    real pulse[$];
    real symbols_re[MAX_CARRIERS][$];
    real symbols_im[MAX_CARRIERS][$];
    longint sample_index;

    function new(int slot_list[$], real amplitude);
      slots = slot_list;
      this.amplitude = amplitude;
      rrc_taps(SAMPLES_PER_SYMBOL, TX_SPAN, 6.0, pulse);
      if (slots.size() > MAX_CARRIERS) $fatal(1, "at most %0d carriers", MAX_CARRIERS);
      foreach (slots[c]) phase.push_back(2.0 * PI * ($urandom % 1000) / 1000.0);
      sample_index = 0;
    endfunction

    function real qpsk();
      return ($urandom % 2) ? 1.0 / $sqrt(2.0) : -1.0 / $sqrt(2.0);
    endfunction

    // Next complex sample, quantized to the 10-bit ADC
    function void next(output int x_i, output int x_q);
      real sum_re;
      real sum_im;
      real base_re;
      real base_im;
      real g;
      real angle;
      longint first;
      int offset;
      sum_re = 0.0;
      sum_im = 0.0;
      foreach (slots[c]) begin
        while (symbols_re[c].size() < sample_index / SAMPLES_PER_SYMBOL + 2 * TX_SPAN + 2) begin
          symbols_re[c].push_back(qpsk());
          symbols_im[c].push_back(qpsk());
        end
        base_re = 0.0;
        base_im = 0.0;
        first   = sample_index / SAMPLES_PER_SYMBOL;
        for (longint j = first; j <= first + 2 * TX_SPAN; j++) begin
          offset = int'(sample_index - (j - TX_SPAN) * SAMPLES_PER_SYMBOL) + TX_SPAN * SAMPLES_PER_SYMBOL;
          if (offset < 0 || offset >= pulse.size()) continue;
          g = pulse[offset];
          base_re += g * symbols_re[c][j];
          base_im += g * symbols_im[c][j];
        end
        angle = 2.0 * PI * ((slots[c] * sample_index) % POINTS) / POINTS + phase[c];
        sum_re += base_re * $cos(angle) - base_im * $sin(angle);
        sum_im += base_re * $sin(angle) + base_im * $cos(angle);
      end
      x_i =
          int'(bmcd_sat(longint'(bmcd_fft_model::bmcd_round_real(amplitude * sum_re)), BMCD_ADC_W));
      x_q =
          int'(bmcd_sat(longint'(bmcd_fft_model::bmcd_round_real(amplitude * sum_im)), BMCD_ADC_W));
      sample_index++;
    endfunction
  endclass

  class frontend_tick;
    int x_re[POINTS];
    int x_im[POINTS];
    bit [25:0] tag;
    bit saturated;
  endclass

  // Beam port, time base and the model chain
  class frontend_driver;
    virtual bmcd_beam_if vif;
    bmcd_in_model in_model;
    bmcd_pfb_model pfb_model;
    bmcd_fft_model fft_model;
    carrier_source source;
    frontend_tick sent[$];
    string mode;
    longint frame_start;
    longint cycle;
    int frame;
    int frame_ticks;
    int ticks_sent;

    function new(virtual bmcd_beam_if vif, int coef[BMCD_PROTO_TAPS/2], string mode);
      this.vif = vif;
      this.mode = mode;
      in_model = new();
      in_model.dc_enable = 1;
      in_model.dc_shift = 18;
      in_model.gain = 4096;
      in_model.sat_threshold = 2;
      pfb_model = new();
      for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) pfb_model.coef[i] = coef[i];
      pfb_model.load_rows();
      fft_model   = new();
      frame_ticks = 96;
      restart();
    endfunction

    function void restart();
      in_model.reset();
      pfb_model.reset();
      frame_start = 3 + $urandom % 40;
      cycle = 0;
      frame = int'($urandom % 256);
    endfunction

    function void idle();
      vif.s_beam_tvalid <= 1'b0;
      vif.s_beam_tdata <= $urandom;
      vif.tick_last <= 1'b0;
      vif.tick_tag <= 26'($urandom);
    endfunction

    function void drive();
      int x_i;
      int x_q;
      longint index;
      bit last;
      bit [25:0] tag;
      bmcd_in_sample sample;
      frontend_tick tick;

      // Beam sample
      if (source != null) source.next(x_i, x_q);
      else begin
        x_i = ($urandom % 50 == 0) ? 511 : -512 + int'($urandom % 1024);
        x_q = -512 + int'($urandom % 1024);
      end
      vif.s_beam_tvalid <= 1'b1;
      vif.s_beam_tdata  <= {6'($urandom), 10'(x_q), 6'($urandom), 10'(x_i)};

      // Time base, tick n at sample 40 n + 31 of the frame
      index = cycle - frame_start;
      last  = 0;
      tag   = '0;
      if (index >= 0 && index % BMCD_TICK_CYCLES == BMCD_TICK_POINT) begin
        last = 1;
        if (index / BMCD_TICK_CYCLES == frame_ticks - 1) begin
          frame_start += frame_ticks * BMCD_TICK_CYCLES;
        end
        tag = {8'(frame), 18'(index / BMCD_TICK_CYCLES)};
        if (index / BMCD_TICK_CYCLES == frame_ticks - 1) frame = (frame + 1) % 256;
      end
      vif.tick_last <= last;
      vif.tick_tag  <= last ? tag : 26'($urandom);

      // Model chain
      sample = in_model.step(1'b1, {6'd0, 10'(x_q), 6'd0, 10'(x_i)}, last, tag);
      pfb_model.push(sample.y_i, sample.y_q);
      if (last) begin
        pfb_model.tick(int'(tag[17:0]));
        fft_model.run(pfb_model.u_i, pfb_model.u_q);
        tick = new();
        tick.x_re = fft_model.x_re;
        tick.x_im = fft_model.x_im;
        tick.tag = tag;
        tick.saturated = sample.tick_saturated;
        sent.push_back(tick);
        ticks_sent++;
      end
      cycle++;
    endfunction
  endclass

  class frontend_result;
    int x_re[POINTS];
    int x_im[POINTS];
    bit seen[POINTS];
    bit [25:0] tag;
    bit saturated;
    bit coef_error;
    int pairs;
  endclass

  class frontend_monitor;
    virtual bmcd_bins_if vif;
    frontend_result current;
    frontend_result done[$];
    int errors;

    function new(virtual bmcd_bins_if vif);
      this.vif = vif;
      errors   = 0;
    endfunction

    function void sample ();
      if (!vif.m_valid) return;
      if (vif.m_first) begin
        if (current != null) begin
          $display("ERROR: new tick after %0d pairs", current.pairs);
          errors++;
        end
        current = new();
        current.tag = vif.m_tag;
        current.saturated = vif.m_saturated;
        current.coef_error = vif.m_coef_error;
      end else if (current == null) begin
        $display("ERROR: bins without a first pair");
        errors++;
        return;
      end
      if (current.seen[vif.m_bin_a] || current.seen[vif.m_bin_b] || vif.m_bin_a == vif.m_bin_b) begin
        $display("ERROR: bin presented twice in tick %h", current.tag);
        errors++;
      end
      current.seen[vif.m_bin_a] = 1;
      current.seen[vif.m_bin_b] = 1;
      current.x_re[vif.m_bin_a] = bmcd_sext(vif.m_data_a[17:0], 18);
      current.x_im[vif.m_bin_a] = bmcd_sext(vif.m_data_a[35:18], 18);
      current.x_re[vif.m_bin_b] = bmcd_sext(vif.m_data_b[17:0], 18);
      current.x_im[vif.m_bin_b] = bmcd_sext(vif.m_data_b[35:18], 18);
      current.pairs++;
      if (current.pairs == PAIRS) begin
        done.push_back(current);
        current = null;
      end
    endfunction
  endclass

  // Bit-exact comparison and the slot record for the measurement
  class frontend_scoreboard;
    frontend_tick expected[$];
    int compared;
    int errors;
    int slot;
    real slot_re[$];
    real slot_im[$];

    function new(int slot);
      this.slot = slot;
      compared = 0;
      errors = 0;
    endfunction

    function void compare(frontend_result result);
      frontend_tick tick;
      int bad_bins;
      if (expected.size() == 0) begin
        $display("ERROR: output tick %h never sent", result.tag);
        errors++;
        return;
      end
      tick = expected.pop_front();
      if (result.tag != tick.tag || result.saturated != tick.saturated || result.coef_error) begin
        if (errors < 20)
          $display(
              "ERROR: tick %0d tag %h sat %0d coef %0d, expected %h %0d 0",
              compared,
              result.tag,
              result.saturated,
              result.coef_error,
              tick.tag,
              tick.saturated
          );
        errors++;
      end
      bad_bins = 0;
      for (int k = 0; k < POINTS; k++)
      if (!result.seen[k] || result.x_re[k] != tick.x_re[k] || result.x_im[k] != tick.x_im[k]) begin
        if (bad_bins == 0 && errors < 20)
          $display(
              "ERROR: tick %0d (tag %h) bin %0d got (%0d, %0d), expected (%0d, %0d)",
              compared,
              tick.tag,
              k,
              result.x_re[k],
              result.x_im[k],
              tick.x_re[k],
              tick.x_im[k]
          );
        bad_bins++;
      end
      if (bad_bins > 0) begin
        if (errors < 20) $display("ERROR: tick %0d has %0d wrong bins", compared, bad_bins);
        errors++;
      end
      slot_re.push_back(result.x_re[slot]);
      slot_im.push_back(result.x_im[slot]);
      compared++;
    endfunction

    // Mean power after a floating-point RRC at two samples per symbol
    function real filtered_power(int skip);
      real taps[$];
      real sum_re;
      real sum_im;
      real power;
      int count;
      rrc_taps(2, RX_SPAN, 6.0, taps);
      power = 0.0;
      count = 0;
      for (int n = skip; n < slot_re.size(); n++) begin
        sum_re = 0.0;
        sum_im = 0.0;
        foreach (taps[i]) begin
          if (n - i < 0) break;
          sum_re += taps[i] * slot_re[n-i];
          sum_im += taps[i] * slot_im[n-i];
        end
        power += sum_re * sum_re + sum_im * sum_im;
        count++;
      end
      return (count > 0) ? power / count : 0.0;
    endfunction
  endclass

endpackage

module tb_bmcd_frontend;

  import bmcd_model_pkg::*;
  import bmcd_coef_rom_pkg::*;
  import bmcd_frontend_tb_pkg::*;

  localparam int SLOT = 20;
  localparam int SETTLE_TICKS = 120;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_beam_if beam (.clk(clk));
  bmcd_bins_if slots (.clk(clk));
  bmcd_coef_if coef (.clk(clk));

  // Conditioned samples
  wire        in_valid;
  wire [23:0] in_data;
  wire        in_tick_last;
  wire [25:0] in_tick_tag;
  wire        in_tick_saturated;

  // Branch outputs
  wire        pfb_valid;
  wire        pfb_first;
  wire [35:0] pfb_data_a;
  wire [35:0] pfb_data_b;
  wire [25:0] pfb_tag;
  wire        pfb_saturated;
  wire        pfb_coef_error;

  wire [31:0] stat_in_saturated;
  wire [31:0] stat_out_saturated;
  wire [31:0] stat_beam_gaps;
  wire [22:0] stat_power;
  wire [22:0] stat_peak;
  wire        stat_power_update;

  bmcd_in beam_input (
      .clk(clk),
      .rst_n(beam.rst_n),
      .s_beam_tvalid(beam.s_beam_tvalid),
      .s_beam_tdata(beam.s_beam_tdata),
      .tick_last(beam.tick_last),
      .tick_tag(beam.tick_tag),
      .cfg_dc_enable(1'b1),
      .cfg_dc_shift(5'd18),
      .cfg_gain(16'd4096),
      .cfg_sat_threshold(6'd2),
      .cfg_power_window(5'd10),
      .cfg_power_restart(1'b0),
      .stat_clear_in_saturated(1'b0),
      .stat_clear_out_saturated(1'b0),
      .stat_clear_beam_gaps(1'b0),
      .stat_in_saturated(stat_in_saturated),
      .stat_out_saturated(stat_out_saturated),
      .stat_beam_gaps(stat_beam_gaps),
      .stat_power(stat_power),
      .stat_peak(stat_peak),
      .stat_power_update(stat_power_update),
      .m_valid(in_valid),
      .m_data(in_data),
      .m_tick_last(in_tick_last),
      .m_tick_tag(in_tick_tag),
      .m_tick_saturated(in_tick_saturated)
  );

  bmcd_pfb filter_bank (
      .clk(clk),
      .rst_n(beam.rst_n),
      .s_valid(in_valid),
      .s_data(in_data),
      .s_tick_last(in_tick_last),
      .s_tick_tag(in_tick_tag),
      .s_tick_saturated(in_tick_saturated),
      .coef_req(coef.coef_req),
      .coef_branch(coef.coef_branch),
      .coef_row(coef.coef_row),
      .coef_error(coef.coef_error),
      .m_valid(pfb_valid),
      .m_first(pfb_first),
      .m_data_a(pfb_data_a),
      .m_data_b(pfb_data_b),
      .m_tag(pfb_tag),
      .m_saturated(pfb_saturated),
      .m_coef_error(pfb_coef_error)
  );

  bmcd_fft transform (
      .clk(clk),
      .rst_n(beam.rst_n),
      .s_valid(pfb_valid),
      .s_first(pfb_first),
      .s_data_a(pfb_data_a),
      .s_data_b(pfb_data_b),
      .s_tag(pfb_tag),
      .s_saturated(pfb_saturated),
      .s_coef_error(pfb_coef_error),
      .slot_idle(64'd0),
      .m_valid(slots.m_valid),
      .m_first(slots.m_first),
      .m_bin_a(slots.m_bin_a),
      .m_data_a(slots.m_data_a),
      .m_bin_b(slots.m_bin_b),
      .m_data_b(slots.m_data_b),
      .m_tag(slots.m_tag),
      .m_saturated(slots.m_saturated),
      .m_coef_error(slots.m_coef_error),
      .m_hold_a(),
      .m_hold_b()
  );

  bmcd_coef_rom rom;
  frontend_driver driver;
  frontend_monitor monitor;
  frontend_scoreboard scoreboard;
  string mode;
  string coef_file;
  int seed;
  int ticks;
  int phase;
  int reset_cycles;
  int total_errors;
  longint cycle;
  longint watchdog;
  real power_all;
  real power_leak;
  real rejection;

  // Start a run: random beam, or carriers in the slot and its neighbours
  function automatic void start_phase(int which);
    int slot_list[$];
    driver.restart();
    driver.source = null;
    if (mode == "rejection") begin
      slot_list = (which == 0) ? '{SLOT - 1, SLOT, SLOT + 1} : '{SLOT - 1, SLOT + 1};
      driver.source = new(slot_list, 70.0);
    end
    scoreboard.expected.delete();
    scoreboard.slot_re.delete();
    scoreboard.slot_im.delete();
    monitor.current = null;
    $display(
        "INFO phase %0d, %0s", which,
        (mode == "rejection") ? ((which == 0) ? "slots 19, 20 and 21" : "slots 19 and 21 only") : "random beam");
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 300;
    if (!$value$plusargs("coef_file=%s", coef_file))
      coef_file = "dv/tests/cases/coef/prototype_h0_511.hex";
    void'($urandom(seed));
    rom = new(coef);
    if (rom.load_hex(coef_file)) $display("INFO prototype from %s", coef_file);
    else begin
      rom.fill_windowed_sinc(4.096e6, 9.0);
      $display("INFO %s not found, provisional windowed-sinc prototype", coef_file);
    end
    driver = new(beam, rom.coef, mode);
    monitor = new(slots);
    scoreboard = new(SLOT);
    watchdog = longint'(ticks) * 2 * 40 + 20000;
    $display("INFO front-end bench, mode %s, seed %0d, %0d ticks per phase", mode, seed, ticks);
    beam.rst_n = 1'b0;
    beam.s_beam_tvalid = 1'b0;
    beam.tick_last = 1'b0;
    cycle = 0;
    phase = 0;
    reset_cycles = 4;
    start_phase(0);
  end

  // Sample and drive on the falling edge, clear of the DUT's rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;

    // Sample outputs
    if (reset_cycles == 0) begin
      monitor.sample();
      while (monitor.done.size() > 0) scoreboard.compare(monitor.done.pop_front());
    end
    rom.step();

    // Drive inputs for the coming edge
    if (reset_cycles > 0) begin
      reset_cycles--;
      beam.rst_n <= 1'b0;
      driver.idle();
    end else begin
      beam.rst_n <= 1'b1;
      driver.drive();
      while (driver.sent.size() > 0) scoreboard.expected.push_back(driver.sent.pop_front());
    end

    if (scoreboard.compared >= ticks && reset_cycles == 0) begin
      total_errors = scoreboard.errors + monitor.errors;
      $display("INFO phase %0d done, %0d ticks compared", phase, scoreboard.compared);
      if (mode == "rejection" && phase == 0) begin
        power_all = scoreboard.filtered_power(SETTLE_TICKS);
        phase = 1;
        reset_cycles = 3;
        scoreboard.compared = 0;
        start_phase(1);
      end else begin
        if (mode == "rejection") begin
          power_leak = scoreboard.filtered_power(SETTLE_TICKS);
          if (power_leak <= 0.0) $fatal(1, "frontend: no leakage power measured");
          rejection = 10.0 * $log10((power_all - power_leak) / power_leak);
          $display("MEASURE slot_power_desired %0.1f", power_all - power_leak);
          $display("MEASURE slot_power_leakage %0.4f", power_leak);
          $display("MEASURE adjacent_slot_rejection_db %0.2f", rejection);
        end
        if (total_errors != 0) $fatal(1, "frontend: %0d errors", total_errors);
        if (mode == "rejection" && rejection < 50.0)
          $fatal(1, "frontend: adjacent-slot rejection %0.2f dB below 50 dB", rejection);
        $display("TEST PASSED");
        $finish;
      end
    end
    if (scoreboard.errors + monitor.errors > 50) $fatal(1, "frontend: too many errors");
    if (cycle % 8000 == 0 && cycle > 0)
      $display("INFO cycle %0d, %0d ticks compared", cycle, scoreboard.compared);
    if (cycle > watchdog) $fatal(1, "frontend: watchdog at cycle %0d", cycle);
  end

endmodule
