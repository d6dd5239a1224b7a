// Polyphase filter unit testbench

interface bmcd_pfb_if (
    input logic clk
);
  logic        rst_n;
  logic        s_valid;
  logic [23:0] s_data;
  logic        s_tick_last;
  logic [25:0] s_tick_tag;
  logic        s_tick_saturated;
  logic        m_valid;
  logic        m_first;
  logic [35:0] m_data_a;
  logic [35:0] m_data_b;
  logic [25:0] m_tag;
  logic        m_saturated;
  logic        m_coef_error;
endinterface

package bmcd_pfb_tb_pkg;

  import bmcd_model_pkg::*;
  import bmcd_coef_rom_pkg::*;

  localparam int BRANCHES = 64;
  localparam int PAIRS = 32;
  localparam int FAULT_MARGIN = 160;
  localparam int MAX_LATENCY = 80;
  localparam int MIN_SPACING = 32;

  // State of a row for one tick
  typedef enum int {
    ROW_CLEAN,
    ROW_FAULTY,
    ROW_EITHER
  } row_state_e;

  class pfb_tick;
    int u_i[BRANCHES];
    int u_q[BRANCHES];
    int alt_i[BRANCHES];
    int alt_q[BRANCHES];
    row_state_e state[BRANCHES];
    bit [25:0] tag;
    bit saturated;
    longint cycle;
  endclass

  // Beam-side samples and the tick schedule
  class pfb_generator;
    string mode;
    int frame_ticks;
    int tick;
    int frame;
    int until_tick;
    int restarts;
    int ticks_sent;
    int start_delay;
    bit started;
    bit directed_done;
    int gap_percent;
    int gap_left;
    int gap_cycles;
    int forced_gap;
    bit hold_gaps;
    bit have_kept;
    longint kept_cycle;
    int since_kept;
    int dropped;
    int tight_kept;
    int stretched_kept;

    function new(string mode, int gap_percent);
      this.mode = mode;
      this.gap_percent = gap_percent;
      frame_ticks = 8 * (2 + int'($urandom % 4));
      restarts = 0;
      gap_cycles = 0;
      dropped = 0;
      tight_kept = 0;
      stretched_kept = 0;
      restart_stream();
    endfunction

    function int pick(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction

    // Stream after reset, first tick at a random point and tick number
    function void restart_stream();
      int value;
      tick = pick(0, frame_ticks - 1);
      frame = pick(0, 255);
      until_tick = pick(0, 120);
      start_delay = pick(0, 12);
      started = 0;
      gap_left = 0;
      forced_gap = 0;
      hold_gaps = 0;
      have_kept = 0;
      since_kept = 0;

      // Directed start for a first run, from plusargs
      if (!directed_done) begin
        directed_done = 1;
        if ($value$plusargs("first_tick=%d", value)) tick = value;
        if ($value$plusargs("first_sample=%d", value)) until_tick = value;
        if ($value$plusargs("start_delay=%d", value)) start_delay = value;
      end
      ticks_sent = 0;
    endfunction

    function int sample_value();
      case (mode)
        "fullscale": return ($urandom % 3 == 0) ? -2048 : (($urandom % 2) ? 2047 : -2047);
        "mixed":
        return ((ticks_sent / 4) % 2 == 0) ? (($urandom % 2) ? 2047 : -2048) : pick(-2048, 2047);
        default: return pick(-2048, 2047);
      endcase
    endfunction

    // Cycle with s_valid low, in short runs and now and then a long one
    function bit take_gap();
      if (forced_gap > 0) begin
        forced_gap--;
        gap_cycles++;
        return 1;
      end
      if (gap_percent == 0 || hold_gaps) return 0;
      if (gap_left == 0 && $urandom % 100 < gap_percent)
        gap_left = ($urandom % 400 == 0) ? pick(20, 120) : pick(1, 3);
      if (gap_left == 0) return 0;
      gap_left--;
      gap_cycles++;
      return 1;
    endfunction

    function void advance_tag();
      tick++;
      if (tick == frame_ticks) begin
        tick  = 0;
        frame = (frame + 1) % 256;
      end
    endfunction

    // Check a tick at this cycle against the last tick taken
    function bit too_close(longint cycle);
      return have_kept && cycle - kept_cycle < MIN_SPACING;
    endfunction

    // Pick the spacing to the next tick, around the 32-cycle limit
    function void schedule_close(longint cycle);
      int cycles;
      int spacing;
      int target;
      cycles = have_kept ? int'(cycle - kept_cycle) : MIN_SPACING;
      if (!have_kept) since_kept = 0;
      hold_gaps  = 0;
      forced_gap = 0;

      case ($urandom % 8)
        // Place it close in samples, gaps decide the cycles
        0, 1: begin
          if (since_kept < MIN_SPACING - 1) spacing = pick(1, MIN_SPACING - 1 - since_kept);
          else spacing = pick(1, 8);
        end

        // Stretch a close tick to 32 cycles or more with a gap
        2: begin
          if (gap_percent > 0 && since_kept < MIN_SPACING - 1) begin
            spacing = pick(1, MIN_SPACING - 1 - since_kept);
            forced_gap = MIN_SPACING - cycles - spacing;
            if (forced_gap < 0) forced_gap = 0;
            forced_gap += pick(0, 2);
          end else spacing = MIN_SPACING;
        end

        // Land exactly 31 or 32 cycles after the last tick taken
        3, 4: begin
          target = MIN_SPACING - int'($urandom % 2);
          hold_gaps = 1;
          spacing = (target > cycles) ? target - cycles : MIN_SPACING;
        end

        5: spacing = pick(MIN_SPACING + 1, 40);
        default: spacing = pick(41, 71);
      endcase
      until_tick = spacing - 1;
      advance_tag();
    endfunction

    // Next tick, with a jump to tick 0 of a new frame now and then
    function void schedule_next(longint cycle);
      bit jump;
      int low;
      if (mode == "close_drop") begin
        schedule_close(cycle);
        return;
      end
      low  = (mode == "close") ? 32 : 40;
      jump = (mode == "restart" || mode == "close") && ($urandom % 5 == 0);
      if (jump) begin
        tick = 0;
        frame = (frame + 1) % 256;
        until_tick = pick(low, 71) - 1;
        restarts++;
      end else begin
        advance_tag();
        until_tick = 39;
      end
    endfunction
  endclass

  // Drives one sample per cycle and feeds the model
  class pfb_driver;
    virtual bmcd_pfb_if vif;
    bmcd_pfb_model model;
    bmcd_coef_rom rom;
    pfb_tick sent[$];
    bit [25:0] dropped_tags[$];
    string dropped_notes[$];

    function new(virtual bmcd_pfb_if vif, bmcd_coef_rom rom);
      this.vif = vif;
      this.rom = rom;
      model = new();
      for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) model.coef[i] = rom.coef[i];
      model.load_rows();
    endfunction

    function void idle();
      vif.s_valid <= 1'b0;
      vif.s_data <= 24'($urandom);
      vif.s_tick_last <= 1'b0;
      vif.s_tick_tag <= 26'($urandom);
      vif.s_tick_saturated <= 1'($urandom);
    endfunction

    // Fault state of one row over the cycles that can read it for this tick
    function row_state_e row_state(int pair, longint cycle, output coef_fault fault);
      coef_fault early;
      coef_fault late;
      early = rom.fault_at(pair, cycle - FAULT_MARGIN);
      late  = rom.fault_at(pair, cycle + FAULT_MARGIN);
      fault = (early != null) ? early : late;
      foreach (rom.faults[i])
      if (rom.faults[i].branch == pair && rom.faults[i].end_cycle > cycle - FAULT_MARGIN &&
            rom.faults[i].start_cycle <= cycle + FAULT_MARGIN && fault == null)
        fault = rom.faults[i];
      if (fault == null) return ROW_CLEAN;
      if (early == fault && late == fault) return ROW_FAULTY;
      return ROW_EITHER;
    endfunction

    function pfb_tick expect_tick(int tick_field, bit [25:0] tag, bit saturated, longint cycle);
      pfb_tick expected;
      coef_fault fault;
      int taps[BMCD_BRANCH_TAPS];
      int p;
      int pair;
      row_state_e state;
      expected = new();
      model.tick(tick_field);
      for (int r = 0; r < BRANCHES; r++) begin
        expected.u_i[r] = model.u_i[r];
        expected.u_q[r] = model.u_q[r];
        p = (model.shift_state - r + BRANCHES) % BRANCHES;
        pair = (p < PAIRS) ? p : BRANCHES - 1 - p;
        state = row_state(pair, cycle, fault);
        expected.state[r] = state;
        if (state != ROW_CLEAN) begin
          rom.row_taps(pair, fault, taps);
          model.branch(p, taps, expected.alt_i[r], expected.alt_q[r]);
          if (state == ROW_FAULTY) begin
            expected.u_i[r] = expected.alt_i[r];
            expected.u_q[r] = expected.alt_q[r];
          end
        end
      end
      expected.tag = tag;
      expected.saturated = saturated;
      expected.cycle = cycle;
      return expected;
    endfunction

    function void drive(pfb_generator generator, bit in_reset, longint cycle);
      int y_i;
      int y_q;
      bit last;
      bit saturated;
      bit drop;
      int cycles;
      bit [25:0] tag;
      if (in_reset) begin
        idle();
        return;
      end
      if (!generator.started && generator.start_delay > 0) begin
        generator.start_delay--;
        idle();
        return;
      end
      generator.started = 1;
      if (generator.take_gap()) begin
        idle();
        return;
      end
      y_i = generator.sample_value();
      y_q = generator.sample_value();
      last = (generator.until_tick == 0);
      tag = {8'(generator.frame), 18'(generator.tick)};
      saturated = 1'($urandom);
      model.push(y_i, y_q);
      generator.since_kept++;
      vif.s_valid <= 1'b1;
      vif.s_data <= {12'(y_q), 12'(y_i)};
      vif.s_tick_last <= last;
      vif.s_tick_tag <= last ? tag : 26'($urandom);
      vif.s_tick_saturated <= last ? saturated : 1'($urandom);

      // Apply the drop rule in cycles, count the cases near its edge
      if (last) begin
        drop   = generator.too_close(cycle);
        cycles = int'(cycle - generator.kept_cycle);
        if (drop) begin
          dropped_tags.push_back(tag);
          dropped_notes.push_back(
              $sformatf(
              "%0d samples and %0d cycles after the last kept tick", generator.since_kept, cycles));
          generator.dropped++;
        end else begin
          if (generator.have_kept && cycles == MIN_SPACING) generator.tight_kept++;
          if (generator.have_kept && generator.since_kept < MIN_SPACING) generator.stretched_kept++;
          sent.push_back(expect_tick(generator.tick, tag, saturated, cycle));
          generator.have_kept  = 1;
          generator.kept_cycle = cycle;
          generator.since_kept = 0;
        end
      end

      if (last) begin
        generator.ticks_sent++;
        generator.schedule_next(cycle);
      end else generator.until_tick--;
    endfunction
  endclass

  class pfb_result;
    int u_i[BRANCHES];
    int u_q[BRANCHES];
    bit [25:0] tag;
    bit saturated;
    bit coef_error;
    int pairs;
    longint cycle;
  endclass

  // Collects 32 consecutive output cycles per tick
  class pfb_monitor;
    virtual bmcd_pfb_if vif;
    pfb_result current;
    pfb_result done[$];
    int errors;

    function new(virtual bmcd_pfb_if vif);
      this.vif = vif;
      errors   = 0;
    endfunction

    function void sample (longint cycle);
      if (current != null && !vif.m_valid) begin
        $display("ERROR: tick output broken after %0d cycles at cycle %0d", current.pairs, cycle);
        errors++;
        current = null;
      end
      if (!vif.m_valid) return;
      if (vif.m_first) begin
        if (current != null) begin
          $display("ERROR: m_first after %0d cycles of the previous tick", current.pairs);
          errors++;
        end
        current = new();
        current.tag = vif.m_tag;
        current.saturated = vif.m_saturated;
        current.coef_error = vif.m_coef_error;
        current.cycle = cycle;
      end else if (current == null) begin
        $display("ERROR: m_valid without m_first at cycle %0d", cycle);
        errors++;
        return;
      end
      if (vif.m_tag != current.tag || vif.m_saturated != current.saturated ||
          vif.m_coef_error != current.coef_error) begin
        $display("ERROR: tag or flags change inside a tick at cycle %0d", cycle);
        errors++;
      end
      current.u_i[current.pairs] = bmcd_sext(vif.m_data_a[17:0], 18);
      current.u_q[current.pairs] = bmcd_sext(vif.m_data_a[35:18], 18);
      current.u_i[current.pairs+PAIRS] = bmcd_sext(vif.m_data_b[17:0], 18);
      current.u_q[current.pairs+PAIRS] = bmcd_sext(vif.m_data_b[35:18], 18);
      current.pairs++;
      if (current.pairs == PAIRS) begin
        done.push_back(current);
        current = null;
      end
    endfunction
  endclass

  class pfb_scoreboard;
    pfb_tick expected[$];
    longint latency;
    int compared;
    int errors;
    int shown;
    int saturated_points;
    int faulty_ticks;
    int shift_seen[8];
    string dropped[bit [25:0]];

    function new();
      latency = -1;
      compared = 0;
      errors = 0;
      shown = 0;
      saturated_points = 0;
      faulty_ticks = 0;
    endfunction

    function void report(string text);
      if (shown < 20) $display("ERROR: %s", text);
      shown++;
      errors++;
    endfunction

    function void compare(pfb_result result);
      pfb_tick tick;
      bit used_faulty;
      bit match_clean;
      bit match_alt;
      if (dropped.exists(result.tag)) begin
        report($sformatf("output for tick %h, which came %0s", result.tag, dropped[result.tag]));
        return;
      end
      if (expected.size() == 0) begin
        report($sformatf("output tick with tag %h that was never sent", result.tag));
        return;
      end
      tick = expected.pop_front();
      if (latency < 0) latency = result.cycle - tick.cycle;
      else if (result.cycle - tick.cycle != latency)
        report($sformatf("latency %0d, earlier %0d", result.cycle - tick.cycle, latency));
      if (result.tag != tick.tag || result.saturated != tick.saturated)
        report($sformatf(
               "tick %0d tag %h sat %0d, expected %h %0d",
               compared,
               result.tag,
               result.saturated,
               tick.tag,
               tick.saturated
               ));
      shift_seen[tick.tag[2:0]]++;
      used_faulty = 0;
      for (int r = 0; r < BRANCHES; r++) begin
        match_clean = (tick.state[r] != ROW_FAULTY) && result.u_i[r] == tick.u_i[r] &&
            result.u_q[r] == tick.u_q[r];
        match_alt = (tick.state[r] != ROW_CLEAN) && result.u_i[r] == tick.alt_i[r] &&
            result.u_q[r] == tick.alt_q[r];
        if (tick.state[r] == ROW_FAULTY)
          match_alt = result.u_i[r] == tick.u_i[r] && result.u_q[r] == tick.u_q[r];
        if (!match_clean && !match_alt)
          report($sformatf(
                 "tick %0d (tag %h) u[%0d] got (%0d, %0d), expected (%0d, %0d)",
                 compared,
                 tick.tag,
                 r,
                 result.u_i[r],
                 result.u_q[r],
                 tick.u_i[r],
                 tick.u_q[r]
                 ));
        if (match_alt && !match_clean) used_faulty = 1;
        if (tick.u_i[r] == 131071 || tick.u_i[r] == -131072) saturated_points++;
      end
      if (used_faulty) faulty_ticks++;
      if (used_faulty != result.coef_error)
        report($sformatf(
               "tick %0d coef_error %0d, a faulty row was %0sused",
               compared,
               result.coef_error,
               used_faulty ? "" : "not "
               ));
      compared++;
    endfunction
  endclass

  class pfb_env;
    virtual bmcd_pfb_if vif;
    pfb_generator generator;
    pfb_driver driver;
    pfb_monitor monitor;
    pfb_scoreboard scoreboard;
    bmcd_coef_rom rom;
    longint cycle;
    int in_reset_count;

    function new(virtual bmcd_pfb_if vif, virtual bmcd_coef_if coef_vif, string mode,
                 string coef_mode, int fault_count, int gap_percent);
      this.vif = vif;
      rom = new(coef_vif);
      if (coef_mode == "scaled") rom.fill_random(2048);
      else if (coef_mode == "prototype") begin
        if (!rom.load_hex("dv/tests/cases/coef/prototype_h0_511.hex"))
          rom.fill_windowed_sinc(4.096e6, 9.0);
      end else rom.fill_random(32768);
      add_faults(fault_count);
      generator = new(mode, gap_percent);
      driver = new(vif, rom);
      monitor = new(vif);
      scoreboard = new();
      cycle = 0;
      in_reset_count = 1;
    endfunction

    // Faulty rows over spans of about 20 ticks with clean gaps between
    function void add_faults(int count);
      coef_fault fault;
      longint at;
      at = 600;
      for (int i = 0; i < count; i++) begin
        fault = new();
        at += 400 + $urandom % 800;
        fault.start_cycle = at;
        at += 400 + $urandom % 800;
        fault.end_cycle = at;
        fault.branch = int'($urandom % PAIRS);
        fault.zeroed = ($urandom % 3 == 0) ? 16'hffff : 16'h000f << (4 * ($urandom % 4));
        rom.faults.push_back(fault);
      end
    endfunction

    function void step(bit reset_request);
      cycle++;
      if (in_reset_count >= 2 && vif.m_valid) begin
        $display("ERROR: m_valid during reset at cycle %0d", cycle);
        monitor.errors++;
      end
      if (in_reset_count == 0) monitor.sample(cycle);
      while (monitor.done.size() > 0) scoreboard.compare(monitor.done.pop_front());
      rom.step();

      if (reset_request) begin
        vif.rst_n <= 1'b0;
        if (in_reset_count == 0) begin
          monitor.current = null;
          monitor.done.delete();
          scoreboard.expected.delete();
          driver.sent.delete();
          driver.dropped_tags.delete();
          driver.dropped_notes.delete();
          driver.model.reset();
          generator.restart_stream();
        end
        in_reset_count++;
      end else begin
        vif.rst_n <= 1'b1;
        in_reset_count = 0;
      end
      driver.drive(generator, reset_request, cycle);
      while (driver.sent.size() > 0) scoreboard.expected.push_back(driver.sent.pop_front());
      foreach (driver.dropped_tags[i]) begin
        scoreboard.dropped[driver.dropped_tags[i]] = driver.dropped_notes[i];
      end
      driver.dropped_tags.delete();
      driver.dropped_notes.delete();
    endfunction
  endclass

endpackage

module tb_bmcd_pfb;

  import bmcd_pfb_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_pfb_if bus (.clk(clk));
  bmcd_coef_if coef (.clk(clk));

  bmcd_pfb dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_valid(bus.s_valid),
      .s_data(bus.s_data),
      .s_tick_last(bus.s_tick_last),
      .s_tick_tag(bus.s_tick_tag),
      .s_tick_saturated(bus.s_tick_saturated),
      .coef_req(coef.coef_req),
      .coef_branch(coef.coef_branch),
      .coef_row(coef.coef_row),
      .coef_error(coef.coef_error),
      .m_valid(bus.m_valid),
      .m_first(bus.m_first),
      .m_data_a(bus.m_data_a),
      .m_data_b(bus.m_data_b),
      .m_tag(bus.m_tag),
      .m_saturated(bus.m_saturated),
      .m_coef_error(bus.m_coef_error)
  );

  pfb_env env;
  string mode;
  string coef_mode;
  int seed;
  int ticks;
  int faults;
  int gap_percent;
  int reset_count;
  longint reset_at[$];
  int reset_length[$];
  longint cycle;
  longint watchdog;
  bit reset_now;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("coef=%s", coef_mode)) coef_mode = "full";
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 300;
    if (!$value$plusargs("faults=%d", faults)) faults = 0;
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 0;
    if (!(mode inside {"random", "fullscale", "mixed", "restart", "close", "reset", "close_drop"}))
      $fatal(1, "pfb: unknown mode %s", mode);
    void'($urandom(seed));
    reset_count = (mode == "reset") ? 3 : 0;
    for (int i = 0; i < reset_count; i++) begin
      reset_at.push_back(longint'(40) * ticks * (i + 1) / (reset_count + 1) + $urandom % 40);
      reset_length.push_back(1 + int'($urandom % 6));
    end
    watchdog = longint'(ticks) * 60 + 4000;
    if (mode == "close_drop" || gap_percent > 0) watchdog = longint'(ticks) * 200 + 4000;
    $display(
        "INFO pfb bench, mode %s, coefficients %s, %0d faults, %0d%% gaps, seed %0d, %0d ticks",
        mode, coef_mode, faults, gap_percent, seed, ticks);
    env = new(bus, coef, mode, coef_mode, faults, gap_percent);
    bus.rst_n = 1'b0;
    bus.s_valid = 1'b0;
    bus.s_tick_last = 1'b0;
    cycle = 0;
  end

  // Sample and drive on the falling edge, clear of the DUT's rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;
    reset_now = cycle < 4;
    foreach (reset_at[i])
    if (cycle >= reset_at[i] && cycle < reset_at[i] + reset_length[i]) reset_now = 1;
    env.step(reset_now);
    if (cycle % 4000 == 0 && cycle > 0)
      $display("INFO cycle %0d, %0d ticks compared", cycle, env.scoreboard.compared);
    if (env.scoreboard.compared >= ticks) begin
      if (env.scoreboard.errors + env.monitor.errors != 0)
        $fatal(1, "pfb: %0d errors", env.scoreboard.errors + env.monitor.errors);
      foreach (env.scoreboard.shift_seen[s])
      if (env.scoreboard.shift_seen[s] == 0) $fatal(1, "pfb: shift state %0d never used", s);
      if (faults > 0 && env.scoreboard.faulty_ticks == 0)
        $fatal(1, "pfb: no tick used a faulty row");
      if (env.scoreboard.latency > MAX_LATENCY) $fatal(1, "pfb: latency above %0d", MAX_LATENCY);
      if (gap_percent > 0 && env.generator.gap_cycles == 0) $fatal(1, "pfb: no gap was driven");
      if (mode == "close_drop" && (env.generator.dropped == 0 || env.generator.tight_kept == 0))
        $fatal(
            1,
            "pfb: %0d ticks dropped and %0d kept at the minimum spacing",
            env.generator.dropped,
            env.generator.tight_kept
        );
      if (mode == "close_drop" && gap_percent > 0 && env.generator.stretched_kept == 0)
        $fatal(1, "pfb: no tick kept less than %0d samples after the last kept tick", MIN_SPACING);
      if (mode != "close_drop" && env.generator.dropped != 0)
        $fatal(1, "pfb: %0d ticks dropped outside close_drop", env.generator.dropped);
      $display("MEASURE pfb_latency_cycles %0d", env.scoreboard.latency);
      $display("MEASURE pfb_ticks_compared %0d", env.scoreboard.compared);
      $display("MEASURE pfb_saturated_points %0d", env.scoreboard.saturated_points);
      $display("MEASURE pfb_restarts %0d", env.generator.restarts);
      $display("MEASURE pfb_faulty_ticks %0d", env.scoreboard.faulty_ticks);
      if (mode == "close_drop") begin
        $display("MEASURE pfb_dropped_ticks %0d", env.generator.dropped);
        $display("MEASURE pfb_min_spacing_ticks %0d", env.generator.tight_kept);
        $display("MEASURE pfb_sample_close_kept_ticks %0d", env.generator.stretched_kept);
      end
      if (gap_percent > 0) $display("MEASURE pfb_gap_cycles %0d", env.generator.gap_cycles);
      $display("TEST PASSED");
      $finish;
    end
    if (env.scoreboard.errors + env.monitor.errors > 50) $fatal(1, "pfb: too many errors");
    if (cycle > watchdog)
      $fatal(1, "pfb: watchdog at cycle %0d, %0d ticks compared", cycle, env.scoreboard.compared);
  end

endmodule
