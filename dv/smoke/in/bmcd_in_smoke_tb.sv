// bmcd_in smoke bench

module bmcd_in_smoke_tb;

  localparam int TickCycles = 40;

  bit          clk;
  bit          rst_n;

  logic        s_beam_tvalid;
  logic [31:0] s_beam_tdata;
  logic        tick_last;
  logic [25:0] tick_tag;
  logic        cfg_dc_enable;
  logic [ 4:0] cfg_dc_shift;
  logic [15:0] cfg_gain;
  logic [ 5:0] cfg_sat_threshold;
  logic [ 4:0] cfg_power_window;
  logic        cfg_power_restart;
  logic        stat_clear_in_saturated;
  logic        stat_clear_out_saturated;
  logic        stat_clear_beam_gaps;
  logic [31:0] stat_in_saturated;
  logic [31:0] stat_out_saturated;
  logic [31:0] stat_beam_gaps;
  logic [22:0] stat_power;
  logic [22:0] stat_peak;
  logic        stat_power_update;
  logic        m_valid;
  logic [23:0] m_data;
  logic        m_tick_last;
  logic [25:0] m_tick_tag;
  logic        m_tick_saturated;

  bmcd_in dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_beam_tvalid           (s_beam_tvalid),
      .s_beam_tdata            (s_beam_tdata),
      .tick_last               (tick_last),
      .tick_tag                (tick_tag),
      .cfg_dc_enable           (cfg_dc_enable),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_gain                (cfg_gain),
      .cfg_sat_threshold       (cfg_sat_threshold),
      .cfg_power_window        (cfg_power_window),
      .cfg_power_restart       (cfg_power_restart),
      .stat_clear_in_saturated (stat_clear_in_saturated),
      .stat_clear_out_saturated(stat_clear_out_saturated),
      .stat_clear_beam_gaps    (stat_clear_beam_gaps),
      .stat_in_saturated       (stat_in_saturated),
      .stat_out_saturated      (stat_out_saturated),
      .stat_beam_gaps          (stat_beam_gaps),
      .stat_power              (stat_power),
      .stat_peak               (stat_peak),
      .stat_power_update       (stat_power_update),
      .m_valid                 (m_valid),
      .m_data                  (m_data),
      .m_tick_last             (m_tick_last),
      .m_tick_tag              (m_tick_tag),
      .m_tick_saturated        (m_tick_saturated)
  );

  always #1 clk = ~clk;

  // Reference model of the conditioning arithmetic
  class in_model;
    longint dc_i;
    longint dc_q;
    int     window_flags [$];
    int     saturated_in;
    int     clamped_out;
    longint power_acc;
    longint power_max;
    int     power_count;

    function new();
      dc_i = 0;
      dc_q = 0;
      saturated_in = 0;
      clamped_out = 0;
      power_acc = 0;
      power_max = 0;
      power_count = 0;
      repeat (TickCycles) window_flags.push_back(0);
    endfunction

    function automatic longint round_shift(longint value, int shift);
      return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    endfunction

    // Return the output sample and its clamp flag for one rail
    function automatic int rail(int x, ref longint dc, input bit enable, input int shift,
                                input int gain, output bit clamped);
      longint scaled = longint'(x) <<< 24;
      longint error = scaled - dc;
      longint level;
      longint out;
      int k;
      k = shift < 18 ? 18 : shift > 20 ? 20 : shift;
      if (enable) dc = dc + (error >>> k);
      else dc = 0;
      level = round_shift(error, 20);
      out = round_shift(level * gain, 14);
      clamped = 0;
      if (out > 2047) begin
        out = 2047;
        clamped = 1;
      end
      if (out < -2047) begin
        out = -2047;
        clamped = 1;
      end
      return int'(out);
    endfunction

    function automatic int window_count();
      int total = 0;
      foreach (window_flags[k]) total += window_flags[k];
      return total;
    endfunction
  endclass

  typedef struct {
    int out_i;
    int out_q;
    bit tick;
    bit mark;
    logic [25:0] tag;
  } expect_t;

  expect_t expected        [$];
  longint  power_expected  [$];
  longint  peak_expected   [$];

  in_model model;
  int      seed;
  int      cycles;
  int      gap_percent;
  int      sat_percent;
  int      amplitude;
  int      dc_offset;
  int      gaps_expected;
  int      outputs_checked;
  int      ticks_checked;
  int      marks_seen;
  int      updates_checked;
  int      errors;
  int      window_shift;
  int      first_in_cycle;
  int      first_out_cycle;
  int      cycle;

  function automatic int signext10(logic [9:0] v);
    return int'($signed(v));
  endfunction

  // Drive one beam sample and advance the model
  task automatic drive_sample(bit present, int x_i, int x_q, bit tick, logic [25:0] tag);
    bit clamp_i, clamp_q, saturated;
    expect_t entry;
    s_beam_tvalid <= present;
    s_beam_tdata <= {6'h2a, 10'(x_q), 6'h15, 10'(x_i)};
    tick_last <= tick;
    tick_tag <= tag;
    if (!present) begin
      x_i = 0;
      x_q = 0;
      gaps_expected++;
    end
    saturated = present && (x_i == -512 || x_i == 511 || x_q == -512 || x_q == 511);
    model.saturated_in += saturated;
    void'(model.window_flags.pop_front());
    model.window_flags.push_back(saturated);
    entry.out_i = model.rail(x_i, model.dc_i, cfg_dc_enable, cfg_dc_shift, cfg_gain, clamp_i);
    entry.out_q = model.rail(x_q, model.dc_q, cfg_dc_enable, cfg_dc_shift, cfg_gain, clamp_q);
    model.clamped_out += (clamp_i | clamp_q);
    entry.tick = tick;
    entry.mark = tick && model.window_count() > cfg_sat_threshold;
    entry.tag  = tag;
    expected.push_back(entry);

    // Power window
    begin
      longint p;
      p = longint'(entry.out_i) * entry.out_i + longint'(entry.out_q) * entry.out_q;
      if (model.power_count == 0) begin
        model.power_acc = p;
        model.power_max = p;
      end else begin
        model.power_acc += p;
        if (p > model.power_max) model.power_max = p;
      end
      model.power_count++;
      if (model.power_count == (1 << window_shift)) begin
        power_expected.push_back(model.power_acc >>> window_shift);
        peak_expected.push_back(model.power_max);
        model.power_count = 0;
      end
    end
  endtask

  // Output checker
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      expect_t entry;
      int got_i, got_q;
      if (expected.size() == 0) begin
        $display("ERROR output with no expected sample");
        errors++;
      end else begin
        entry = expected.pop_front();
        got_i = int'($signed(m_data[11:0]));
        got_q = int'($signed(m_data[23:12]));
        if ($isunknown(m_data) || got_i != entry.out_i || got_q != entry.out_q) begin
          if (errors < 10)
            $display(
                "ERROR sample %0d got (%0d,%0d) expected (%0d,%0d)",
                outputs_checked,
                got_i,
                got_q,
                entry.out_i,
                entry.out_q
            );
          errors++;
        end
        if (m_tick_last !== entry.tick) begin
          if (errors < 10) $display("ERROR sample %0d tick_last %b", outputs_checked, m_tick_last);
          errors++;
        end
        if (entry.tick) begin
          ticks_checked++;
          marks_seen += entry.mark;
          if (m_tick_tag !== entry.tag || m_tick_saturated !== entry.mark) begin
            if (errors < 10)
              $display(
                  "ERROR tick at sample %0d tag %h/%h mark %b/%b",
                  outputs_checked,
                  m_tick_tag,
                  entry.tag,
                  m_tick_saturated,
                  entry.mark
              );
            errors++;
          end
        end
        outputs_checked++;
      end
    end
    if (rst_n && stat_power_update) begin
      if (power_expected.size() == 0) begin
        $display("ERROR power update with none expected");
        errors++;
      end else begin
        longint pw;
        longint pk;
        pw = power_expected.pop_front();
        pk = peak_expected.pop_front();
        if (stat_power != 23'(pw) || stat_peak != 23'(pk)) begin
          $display("ERROR power %0d/%0d peak %0d/%0d", stat_power, pw, stat_peak, pk);
          errors++;
        end
        updates_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_in_cycle < 0 && s_beam_tvalid && tick_last) first_in_cycle = cycle;
    if (rst_n && first_out_cycle < 0 && m_valid && m_tick_last) first_out_cycle = cycle;
    cycle++;
  end

  // Watchdog
  initial begin
    #(2 * 400000);
    $display("ERROR watchdog expired");
    $fatal(1, "watchdog");
  end

  initial begin
    int tick_index;
    int x_i, x_q;
    bit present;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 2;
    if (!$value$plusargs("sat_percent=%d", sat_percent)) sat_percent = 5;
    if (!$value$plusargs("amplitude=%d", amplitude)) amplitude = 300;
    if (!$value$plusargs("dc=%d", dc_offset)) dc_offset = 40;
    void'($urandom(seed));
    model = new();
    first_out_cycle = -1;
    first_in_cycle = -1;

    cfg_dc_enable = 1'b1;
    cfg_dc_shift = 5'(16 + $urandom_range(0, 6));
    cfg_gain = 16'($urandom_range(2048, 20000));
    cfg_sat_threshold = 6'($urandom_range(0, 8));
    cfg_power_window = 5'd8;
    begin
      int value;
      if ($value$plusargs("dc_enable=%d", value)) cfg_dc_enable = value[0];
      if ($value$plusargs("gain=%d", value)) cfg_gain = 16'(value);
      if ($value$plusargs("dc_shift=%d", value)) cfg_dc_shift = 5'(value);
      if ($value$plusargs("window=%d", value)) cfg_power_window = 5'(value);
    end
    window_shift = cfg_power_window;
    cfg_power_restart = 0;
    stat_clear_in_saturated = 0;
    stat_clear_out_saturated = 0;
    stat_clear_beam_gaps = 0;
    s_beam_tvalid = 0;
    s_beam_tdata = 0;
    tick_last = 0;
    tick_tag = 0;
    $display("INFO seed %0d dc_enable %0d dc_shift %0d gain %0d threshold %0d window %0d", seed,
             cfg_dc_enable, cfg_dc_shift, cfg_gain, cfg_sat_threshold, cfg_power_window);

    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (7) @(posedge clk);

    // Stream samples with ticks every 40 cycles
    tick_index = 0;
    for (int k = 0; k < cycles; k++) begin
      present = (k == 0) || ($urandom_range(0, 99) >= gap_percent);
      if ($urandom_range(0, 99) < sat_percent) begin
        x_i = $urandom_range(0, 1) ? 511 : -512;
        x_q = $urandom_range(-amplitude, amplitude);
      end else begin
        x_i = dc_offset + $urandom_range(0, 2 * amplitude) - amplitude;
        x_q = -dc_offset + $urandom_range(0, 2 * amplitude) - amplitude;
      end
      if (x_i > 511) x_i = 511;
      if (x_i < -512) x_i = -512;
      if (x_q > 511) x_q = 511;
      if (x_q < -512) x_q = -512;
      drive_sample(present, x_i, x_q, (k % TickCycles) == 31, 26'(tick_index));
      if ((k % TickCycles) == 31) tick_index++;
      @(posedge clk);
      if (k % 5000 == 4999)
        $display("INFO %0d samples driven, %0d checked", k + 1, outputs_checked);
    end

    // Flush without gaps, then check and clear the counters
    for (int k = 0; k < 40; k++) begin
      drive_sample(1, 0, 0, 0, 26'd0);
      stat_clear_in_saturated  <= (k == 30);
      stat_clear_out_saturated <= (k == 30);
      @(posedge clk);
      if (k == 29) begin
        if (stat_in_saturated != 32'(model.saturated_in)) begin
          $display("ERROR in_saturated %0d expected %0d", stat_in_saturated, model.saturated_in);
          errors++;
        end
        if (stat_out_saturated != 32'(model.clamped_out)) begin
          $display("ERROR out_saturated %0d expected %0d", stat_out_saturated, model.clamped_out);
          errors++;
        end
        if (stat_beam_gaps != 32'(gaps_expected)) begin
          $display("ERROR beam_gaps %0d expected %0d", stat_beam_gaps, gaps_expected);
          errors++;
        end
      end
      if (k == 32 && (stat_in_saturated != 0 || stat_out_saturated != 0)) begin
        $display("ERROR counters not cleared");
        errors++;
      end
    end

    $display("MEASURE in_tick_latency_cycles %0d", first_out_cycle - first_in_cycle);
    $display("MEASURE samples_checked %0d ticks %0d marked %0d power_updates %0d", outputs_checked,
             ticks_checked, marks_seen, updates_checked);
    $display("MEASURE in_saturated %0d out_saturated %0d beam_gaps %0d", model.saturated_in,
             model.clamped_out, stat_beam_gaps);
    if (outputs_checked < cycles || updates_checked == 0 || ticks_checked == 0) begin
      $display("ERROR too little checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
