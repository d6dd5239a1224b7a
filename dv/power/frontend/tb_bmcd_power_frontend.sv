// Front-end activity bench

`timescale 1ps / 1ps

package bmcd_power_frontend_pkg;

  localparam int SLOTS = 64;
  localparam real PI = 3.14159265358979323846;
  localparam int SAMPLES_PER_SYMBOL = 80;
  localparam int SPAN = 6;
  localparam int PULSE_TAPS = 2 * SPAN * SAMPLES_PER_SYMBOL + 1;
  localparam int HISTORY = 2 * SPAN + 2;
  localparam real ROLLOFF = 0.25;
  localparam real FULL_SCALE = 512.0;

  // Root-raised-cosine at t symbols from the centre
  function automatic real rrc(real t);
    real a;
    real denominator;
    a = ROLLOFF;
    if (t == 0.0) return 1.0 - a + 4.0 * a / PI;
    denominator = 1.0 - (4.0 * a * t) ** 2;
    if (denominator < 1.0e-9 && denominator > -1.0e-9)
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
    )) / (PI * t * denominator);
  endfunction

  // Every slot carries random QPSK at 4.096 Msymbol/s on the common symbol clock
  class loaded_beam;
    real pulse[PULSE_TAPS];
    real carrier_cos[SLOTS];
    real carrier_sin[SLOTS];
    real symbol_re[SLOTS][HISTORY];
    real symbol_im[SLOTS][HISTORY];
    real rotation_re[SLOTS];
    real rotation_im[SLOTS];
    real scale;
    longint sample_index;
    longint clipped;
    real power_sum;
    longint power_count;

    function new(real backoff_db);
      real energy;
      real angle;
      energy = 0.0;
      for (int k = 0; k < PULSE_TAPS; k++) begin
        pulse[k] = rrc(real'(k - SPAN * SAMPLES_PER_SYMBOL) / SAMPLES_PER_SYMBOL);
        energy += pulse[k] ** 2;
      end

      // Scale each carrier to unit power, then the sum to the back-off
      for (int k = 0; k < PULSE_TAPS; k++) pulse[k] *= $sqrt(SAMPLES_PER_SYMBOL / energy);
      scale = FULL_SCALE * 10.0 ** (-backoff_db / 20.0) / $sqrt(SLOTS);

      for (int s = 0; s < SLOTS; s++) begin
        angle = 2.0 * PI * real'($urandom % 4096) / 4096.0;
        rotation_re[s] = $cos(angle);
        rotation_im[s] = $sin(angle);
        for (int j = 0; j < HISTORY; j++) new_symbol(s, j);
      end
      for (int n = 0; n < SLOTS; n++) begin
        carrier_cos[n] = $cos(2.0 * PI * n / SLOTS);
        carrier_sin[n] = $sin(2.0 * PI * n / SLOTS);
      end
      sample_index = 0;
      clipped = 0;
      power_sum = 0.0;
      power_count = 0;
    endfunction

    function void new_symbol(int slot, int position);
      real re;
      real im;
      re = ($urandom % 2) ? 1.0 / $sqrt(2.0) : -1.0 / $sqrt(2.0);
      im = ($urandom % 2) ? 1.0 / $sqrt(2.0) : -1.0 / $sqrt(2.0);
      symbol_re[slot][position] = re * rotation_re[slot] - im * rotation_im[slot];
      symbol_im[slot][position] = re * rotation_im[slot] + im * rotation_re[slot];
    endfunction

    function int quantize(real value);
      int code;
      code = int'(value);
      if (code > 511 || code < -512) clipped++;
      return (code > 511) ? 511 : (code < -512) ? -512 : code;
    endfunction

    // Next 10-bit complex sample
    function void next(output int x_i, output int x_q);
      real sum_re;
      real sum_im;
      real base_re;
      real base_im;
      real g;
      longint symbol;
      int phase;
      int position;
      int slot_angle;

      // Advance every carrier by one symbol on the grid
      symbol = sample_index / SAMPLES_PER_SYMBOL;
      phase  = int'(sample_index % SAMPLES_PER_SYMBOL);
      if (phase == 0 && sample_index > 0)
        for (int s = 0; s < SLOTS; s++) new_symbol(s, int'((symbol + SPAN) % HISTORY));

      // Shape and mix
      sum_re = 0.0;
      sum_im = 0.0;
      for (int s = 0; s < SLOTS; s++) begin
        base_re = 0.0;
        base_im = 0.0;
        for (int d = -SPAN; d <= SPAN; d++) begin
          g = pulse[phase-d*SAMPLES_PER_SYMBOL+SPAN*SAMPLES_PER_SYMBOL];
          position = int'((symbol + d + HISTORY) % HISTORY);
          base_re += g * symbol_re[s][position];
          base_im += g * symbol_im[s][position];
        end
        slot_angle = int'((s * sample_index) % SLOTS);
        sum_re += base_re * carrier_cos[slot_angle] - base_im * carrier_sin[slot_angle];
        sum_im += base_re * carrier_sin[slot_angle] + base_im * carrier_cos[slot_angle];
      end
      x_i = quantize(scale * sum_re);
      x_q = quantize(scale * sum_im);
      power_sum += real'(x_i * x_i + x_q * x_q);
      power_count++;
      sample_index++;
    endfunction

    function real level_dbfs();
      return 10.0 * $log10(power_sum / power_count / (FULL_SCALE * FULL_SCALE));
    endfunction
  endclass

endpackage

module tb_bmcd_power_frontend;

  import bmcd_power_frontend_pkg::*;

  `include "bmcd_defs.vh"

  localparam int CLOCK_HIGH_PS = 1525;
  localparam int CLOCK_LOW_PS = 1526;
  localparam int RESET_CYCLES = 4;
  localparam int FRAME_TICKS = 8 * BMCD_LTS_MIN;
  localparam int FRAME_OFFSET = 17;
  localparam int WARMUP_CYCLES = 2400;
  localparam int WINDOW_CYCLES = 4000;
  localparam real BACKOFF_DB = 12.0;

  logic clk = 1'b0;
  always begin
    #CLOCK_LOW_PS clk = 1'b1;
    #CLOCK_HIGH_PS clk = 1'b0;
  end

  logic         rst_n;
  logic         beam_valid;
  logic [ 31:0] beam_data;
  logic         tick_last;
  logic [ 25:0] tick_tag;

  // Conditioned samples
  wire          in_valid;
  wire  [ 23:0] in_data;
  wire          in_tick_last;
  wire  [ 25:0] in_tick_tag;
  wire          in_tick_saturated;
  wire  [ 31:0] stat_in_saturated;
  wire  [ 31:0] stat_out_saturated;
  wire  [ 31:0] stat_beam_gaps;
  wire  [ 22:0] stat_power;
  wire  [ 22:0] stat_peak;
  wire          stat_power_update;

  // Branch outputs
  wire          pfb_valid;
  wire          pfb_first;
  wire  [ 35:0] pfb_data_a;
  wire  [ 35:0] pfb_data_b;
  wire  [ 25:0] pfb_tag;
  wire          pfb_saturated;
  wire          pfb_coef_error;

  // Coefficient rows
  wire          coef_req;
  wire  [  4:0] coef_branch;
  logic [255:0] coef_row;
  logic         coef_error;

  // Bins
  wire          fft_valid;
  wire          fft_first;
  wire  [  5:0] fft_bin_a;
  wire  [ 35:0] fft_data_a;
  wire  [  5:0] fft_bin_b;
  wire  [ 35:0] fft_data_b;
  wire  [ 25:0] fft_tag;
  wire          fft_saturated;
  wire          fft_coef_error;

  bmcd_in beam_input (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_beam_tvalid           (beam_valid),
      .s_beam_tdata            (beam_data),
      .tick_last               (tick_last),
      .tick_tag                (tick_tag),
      .cfg_dc_enable           (1'b1),
      .cfg_dc_shift            (5'd16),
      .cfg_gain                (16'd4096),
      .cfg_sat_threshold       (6'd2),
      .cfg_power_window        (5'd10),
      .cfg_power_restart       (1'b0),
      .stat_clear_in_saturated (1'b0),
      .stat_clear_out_saturated(1'b0),
      .stat_clear_beam_gaps    (1'b0),
      .stat_in_saturated       (stat_in_saturated),
      .stat_out_saturated      (stat_out_saturated),
      .stat_beam_gaps          (stat_beam_gaps),
      .stat_power              (stat_power),
      .stat_peak               (stat_peak),
      .stat_power_update       (stat_power_update),
      .m_valid                 (in_valid),
      .m_data                  (in_data),
      .m_tick_last             (in_tick_last),
      .m_tick_tag              (in_tick_tag),
      .m_tick_saturated        (in_tick_saturated)
  );

  bmcd_pfb filter_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (in_valid),
      .s_data          (in_data),
      .s_tick_last     (in_tick_last),
      .s_tick_tag      (in_tick_tag),
      .s_tick_saturated(in_tick_saturated),
      .coef_req        (coef_req),
      .coef_branch     (coef_branch),
      .coef_row        (coef_row),
      .coef_error      (coef_error),
      .m_valid         (pfb_valid),
      .m_first         (pfb_first),
      .m_data_a        (pfb_data_a),
      .m_data_b        (pfb_data_b),
      .m_tag           (pfb_tag),
      .m_saturated     (pfb_saturated),
      .m_coef_error    (pfb_coef_error)
  );

  bmcd_fft transform (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (pfb_valid),
      .s_first     (pfb_first),
      .s_data_a    (pfb_data_a),
      .s_data_b    (pfb_data_b),
      .s_tag       (pfb_tag),
      .s_saturated (pfb_saturated),
      .s_coef_error(pfb_coef_error),
      .m_valid     (fft_valid),
      .m_first     (fft_first),
      .m_bin_a     (fft_bin_a),
      .m_data_a    (fft_data_a),
      .m_bin_b     (fft_bin_b),
      .m_data_b    (fft_data_b),
      .m_tag       (fft_tag),
      .m_saturated (fft_saturated),
      .m_coef_error(fft_coef_error)
  );

  // Coefficient row model, registered like the csr port and held between reads
  logic [15:0] prototype[0:BMCD_PROTO_TAPS/2-1];
  logic [BMCD_COEF_ROW_W-1:0] rows[0:BMCD_COEF_ROWS-1];
  logic request_reg[1:BMCD_COEF_LATENCY-1];
  logic [4:0] branch_reg[1:BMCD_COEF_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i < BMCD_COEF_LATENCY; i++) request_reg[i] <= 1'b0;
      coef_row   <= '0;
      coef_error <= 1'b0;
    end else begin
      request_reg[1] <= coef_req;
      branch_reg[1]  <= coef_branch;
      for (int i = 2; i < BMCD_COEF_LATENCY; i++) begin
        request_reg[i] <= request_reg[i-1];
        branch_reg[i]  <= branch_reg[i-1];
      end
      if (request_reg[BMCD_COEF_LATENCY-1]) coef_row <= rows[branch_reg[BMCD_COEF_LATENCY-1]];
    end
  end

  loaded_beam beam;
  string coef_file;
  string vcd_file;
  int seed;
  int frame;
  longint cycle;
  longint beam_cycle;
  longint first_valid_cycle;
  longint window_start;
  longint window_valid;
  longint watchdog;
  bit dumping;

  // Load the prototype and build the 32 rows
  task automatic load_rows();
    int tap;
    if (!$value$plusargs("coef_file=%s", coef_file))
      coef_file = "dv/tests/cases/coef/prototype_h0_511.hex";
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) prototype[i] = 'x;
    $readmemh(coef_file, prototype);
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++)
      if ($isunknown(prototype[i])) $fatal(1, "power: %s has no tap %0d", coef_file, i);
    for (int p = 0; p < BMCD_COEF_ROWS; p++)
      for (int k = 0; k < BMCD_BRANCH_TAPS; k++) begin
        tap = BMCD_BRANCHES * k + p;
        rows[p][k*BMCD_COEF_W+:BMCD_COEF_W] =
          (tap < BMCD_PROTO_TAPS / 2) ? prototype[tap] : prototype[BMCD_PROTO_TAPS-1-tap];
      end
    $display("INFO prototype from %s", coef_file);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_rows();
    beam = new(BACKOFF_DB);
    $display("INFO %0d slots of RRC-shaped QPSK, %0.1f dB below full scale, seed %0d", SLOTS,
             BACKOFF_DB, seed);
    if ($value$plusargs("vcd=%s", vcd_file))
      $display(
          "INFO dumping %0d cycles from cycle %0d to %s", WINDOW_CYCLES, WARMUP_CYCLES, vcd_file
      );
    rst_n = 1'b0;
    beam_valid = 1'b0;
    beam_data = '0;
    tick_last = 1'b0;
    tick_tag = '0;
    cycle = 0;
    beam_cycle = 0;
    frame = 0;
    first_valid_cycle = -1;
    window_start = -1;
    window_valid = 0;
    dumping = 0;
    watchdog = WARMUP_CYCLES + WINDOW_CYCLES + 2000;
  end

  // Drive on the falling edge, clear of the rising edge
  always @(negedge clk) begin
    int x_i;
    int x_q;
    longint index;

    cycle <= cycle + 1;

    // Release reset, then send the beam and the tick strobes
    if (cycle < RESET_CYCLES) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      beam.next(x_i, x_q);
      beam_valid <= 1'b1;
      beam_data  <= {6'd0, 10'(x_q), 6'd0, 10'(x_i)};
      index = beam_cycle - FRAME_OFFSET;
      tick_last <= 1'b0;
      if (index >= 0 && index % BMCD_TICK_CYCLES == BMCD_TICK_POINT) begin
        tick_last <= 1'b1;
        tick_tag  <= {8'(frame), 18'((index / BMCD_TICK_CYCLES) % FRAME_TICKS)};
        if ((index / BMCD_TICK_CYCLES) % FRAME_TICKS == FRAME_TICKS - 1) frame = (frame + 1) % 256;
      end
      beam_cycle++;
    end

    // Watch the bins
    if (rst_n && fft_valid === 1'b1) begin
      if (first_valid_cycle < 0) begin
        first_valid_cycle = cycle;
        $display("INFO first bins at cycle %0d", cycle);
      end
      if (dumping) window_valid++;
    end

    // Open the window once the pipeline is full
    if (beam_cycle == WARMUP_CYCLES && !dumping) begin
      if (first_valid_cycle < 0) $fatal(1, "power: no bins by cycle %0d", cycle);
      window_start = cycle;
      dumping = 1;
      if (vcd_file != "") begin
        $dumpfile(vcd_file);
        $dumpvars(0, beam_input);
        $dumpvars(0, filter_bank);
        $dumpvars(0, transform);
      end
      $display("INFO window opens at cycle %0d", cycle);
    end

    // Close it and report the beam
    if (dumping && cycle == window_start + WINDOW_CYCLES) begin
      if (vcd_file != "") $dumpflush;
      $display("MEASURE beam_level_dbfs %0.2f", beam.level_dbfs());
      $display("MEASURE beam_clipped_samples %0d", beam.clipped);
      $display("MEASURE window_cycles %0d", WINDOW_CYCLES);
      $display("MEASURE window_bin_pairs %0d", window_valid);

      // A full beam keeps the FFT busy 32 cycles in 40
      if (window_valid < WINDOW_CYCLES * 32 / 40 - 32)
        $fatal(1, "power: only %0d bin pairs in the window", window_valid);
      $display("TEST PASSED");
      $finish;
    end

    if (cycle % 1000 == 0 && cycle > 0) $display("INFO cycle %0d", cycle);
    if (cycle > watchdog) $fatal(1, "power: watchdog at cycle %0d", cycle);
  end

endmodule
