// Beam input unit testbench

interface bmcd_in_if (
    input logic clk
);
  logic        rst_n;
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
endinterface

package bmcd_in_tb_pkg;

  import bmcd_model_pkg::*;

  localparam int COUNTERS = 3;
  localparam int QUIET = 64;
  localparam int CLEAR_SETTLE = 16;
  localparam int RESTART_SEARCH = 24;

  typedef enum int {
    COUNT_IN_SATURATED,
    COUNT_OUT_SATURATED,
    COUNT_BEAM_GAPS
  } counter_e;

  class in_config;
    bit dc_enable;
    int dc_shift;
    int gain;
    int sat_threshold;
    int power_window;
  endclass

  // Beam samples, ticks and clear pulses by test mode
  class in_generator;
    string mode;
    int phase;
    int tick;
    int until_tick;
    int tick_saturated_target;
    int tick_positions[$];
    int dc_offset;
    longint cycle;
    in_config config_now;

    function new(string mode);
      this.mode  = mode;
      config_now = new();
      restart();
    endfunction

    function int pick(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction

    function void restart();
      phase = 0;
      tick = pick(0, 1000);
      until_tick = pick(0, 39);
      dc_offset = pick(-120, 120);
      tick_positions.delete();
    endfunction

    // Configuration for a run segment
    function in_config new_config();
      in_config c;
      c = new();
      c.dc_enable = (mode == "gain" || mode == "ticks") ? $urandom % 2 : (mode != "counters");
      c.dc_shift = pick(0, 31);
      if (mode == "dc") c.dc_shift = pick(16, 22);
      c.gain = 4096;
      case (mode)
        "gain": c.gain = ($urandom % 3 == 0) ? pick(0, 65535) : pick(3000, 9000);
        "random", "reset": c.gain = pick(0, 65535);
        "counters": c.gain = 4200;
        default: c.gain = pick(2048, 8192);
      endcase
      c.sat_threshold = (mode == "ticks") ? pick(0, 41) : pick(0, 63);
      c.power_window = pick(8, 10);
      config_now = c;
      return c;
    endfunction

    // Counter phases: events, quiet with a clear, continuous events
    function bit in_quiet();
      return (mode == "counters") && (phase % 1200) >= 300 && (phase % 1200) < 600;
    endfunction

    function int continuous_kind();
      if (mode != "counters") return -1;
      if ((phase % 1200) >= 600 && (phase % 1200) < 900) return (phase / 1200) % 3;
      if ((phase % 1200) >= 900) return -2;
      return -1;
    endfunction

    // Counter readings follow every cycle's event once the pipeline has filled
    function int steady_kind();
      if (mode != "counters") return -1;
      if ((phase % 1200) >= 600 + QUIET && (phase % 1200) < 900) return (phase / 1200) % 3;
      if ((phase % 1200) >= 900) return -2;
      return -1;
    endfunction

    // Saturated positions of the coming tick window
    function void plan_tick_window(int sat_threshold);
      int count;
      int position;
      tick_positions.delete();
      case ($urandom % 6)
        0: count = sat_threshold;
        1: count = sat_threshold + 1;
        2: count = sat_threshold - 1;
        3: count = 0;
        4: count = 40;
        default: count = pick(0, 40);
      endcase
      if (count < 0) count = 0;
      if (count > 40) count = 40;
      while (tick_positions.size() < count) begin
        position = pick(0, 39);
        if (!(position inside {tick_positions})) tick_positions.push_back(position);
      end
    endfunction

    function int rail_value(int position);
      int kind;
      kind = continuous_kind();
      if (kind == 0) return -512;
      if (kind == 1) return -511;
      if (in_quiet() || kind == -2) return pick(-100, 100);
      case (mode)
        "dc": return dc_offset + pick(-200, 200);
        "ticks":
        return (position inside {tick_positions}) ? (($urandom % 2) ? 511 : -512) : pick(-300, 300);
        "counters": return ($urandom % 8 == 0) ? (($urandom % 2) ? 511 : -512) : pick(-511, 511);
        default: return ($urandom % 16 == 0) ? (($urandom % 2) ? 511 : -512) : pick(-512, 511);
      endcase
    endfunction

    function bit gap_now();
      int kind;
      kind = continuous_kind();
      if (kind == 2) return 1;
      if (kind >= 0 || kind == -2 || in_quiet()) return 0;
      case (mode)
        "random", "counters", "reset": return ($urandom % 20 == 0);
        "gaps": return ($urandom % 3 == 0);
        default: return 0;
      endcase
    endfunction
  endclass

  class in_monitor_sample;
    int y_i;
    int y_q;
    bit tick_last;
    bit [25:0] tag;
    bit tick_saturated;
    longint cycle;
  endclass

  // Output samples, counter values and power updates
  class in_monitor;
    virtual bmcd_in_if vif;
    in_monitor_sample samples[$];
    longint power_updates[$];
    longint peak_updates[$];
    longint update_cycles[$];
    longint counter[COUNTERS];

    function new(virtual bmcd_in_if vif);
      this.vif = vif;
    endfunction

    function void sample (longint cycle);
      in_monitor_sample s;
      if (vif.m_valid) begin
        s = new();
        s.y_i = bmcd_sext(vif.m_data[11:0], 12);
        s.y_q = bmcd_sext(vif.m_data[23:12], 12);
        s.tick_last = vif.m_tick_last;
        s.tag = vif.m_tick_tag;
        s.tick_saturated = vif.m_tick_saturated;
        s.cycle = cycle;
        samples.push_back(s);
      end
      if (vif.stat_power_update) begin
        power_updates.push_back(vif.stat_power);
        peak_updates.push_back(vif.stat_peak);
        update_cycles.push_back(cycle);
      end
      counter[COUNT_IN_SATURATED] = vif.stat_in_saturated;
      counter[COUNT_OUT_SATURATED] = vif.stat_out_saturated;
      counter[COUNT_BEAM_GAPS] = vif.stat_beam_gaps;
    endfunction
  endclass

  // Counter checks that hold whatever the unit latency
  class in_counter_check;
    string name;
    longint events[$];
    longint clears[$];
    longint last_clear;
    longint previous;
    longint drop_due;
    int drops;
    int checks;
    int errors;

    function new(string name);
      this.name = name;
      reset();
      checks = 0;
      drops  = 0;
      errors = 0;
    endfunction

    function void reset();
      events.delete();
      clears.delete();
      last_clear = -1000000;
      previous   = 0;
      drop_due   = -1;
    endfunction

    function bit near_activity(longint cycle);
      foreach (events[i]) if (events[i] > cycle - QUIET) return 1;
      foreach (clears[i]) if (clears[i] > cycle - QUIET) return 1;
      return 0;
    endfunction

    // Events after the latest clear, when nothing happened lately. Events
    // within QUIET cycles of the clear may land on either side of it.
    function void check_quiet(longint cycle, longint value);
      longint low;
      longint high;
      if (near_activity(cycle)) return;
      low  = 0;
      high = 0;
      foreach (events[i]) begin
        if (events[i] >= last_clear + QUIET) low++;
        if (events[i] > last_clear - QUIET) high++;
      end
      checks++;
      if (value < low || value > high) begin
        $display("ERROR: %s counter %0d at cycle %0d, expected %0d to %0d", name, value, cycle,
                 low, high);
        errors++;
      end
    endfunction

    // A clear amid an event in every cycle restarts the count at 1
    function void check_continuous(longint cycle, longint value, bit continuous);
      if (value < previous && continuous) begin
        drops++;
        if (value != 1) begin
          $display("ERROR: %s counter fell to %0d after a clear at cycle %0d", name, value, cycle);
          errors++;
        end
        drop_due = -1;
      end else if (continuous && previous != 0 && value != previous + 1 && drop_due < 0) begin
        $display("ERROR: %s counter stepped from %0d to %0d at cycle %0d", name, previous, value,
                 cycle);
        errors++;
      end
      if (drop_due >= 0 && cycle > drop_due) begin
        $display("ERROR: %s counter not cleared by cycle %0d", name, cycle);
        errors++;
        drop_due = -1;
      end
      previous = value;
    endfunction

    function void trim(longint cycle);
      while (events.size() > 0 && events[0] < cycle - 4 * QUIET && events[0] <= last_clear - QUIET)
      void'(events.pop_front());
      while (clears.size() > 1 && clears[0] < cycle - 4 * QUIET) void'(clears.pop_front());
    endfunction
  endclass

  class in_env;
    virtual bmcd_in_if vif;
    in_generator generator;
    in_monitor monitor;
    bmcd_in_model model;
    bmcd_power_model power;
    in_counter_check counters[COUNTERS];
    in_monitor_sample expected[$];
    longint expected_power[$];
    longint expected_peak[$];
    int window_starts[$];
    longint cycle;
    longint output_index;
    int in_reset_count;
    int in_reset_count_was;
    int compared;
    int errors;
    int power_compared;
    int tick_marks;
    int ticks_checked;
    int clamps;
    bit restart_search;
    in_monitor_sample window_samples[$];
    in_monitor_sample recent[$];
    longint pending_power[$];
    longint pending_peak[$];

    function new(virtual bmcd_in_if vif, string mode);
      this.vif = vif;
      generator = new(mode);
      monitor = new(vif);
      model = new();
      power = new();
      counters[COUNT_IN_SATURATED] = new("in_saturated");
      counters[COUNT_OUT_SATURATED] = new("out_saturated");
      counters[COUNT_BEAM_GAPS] = new("beam_gaps");
      cycle = 0;
      in_reset_count = 1;
      compared = 0;
      errors = 0;
      power_compared = 0;
      tick_marks = 0;
      ticks_checked = 0;
      clamps = 0;
      apply_config(generator.new_config());
      start_search();
    endfunction

    function void apply_config(in_config c);
      model.dc_enable = c.dc_enable;
      model.dc_shift = c.dc_shift;
      model.gain = c.gain;
      model.sat_threshold = c.sat_threshold;
      power.set_window(c.power_window);
      vif.cfg_dc_enable <= c.dc_enable;
      vif.cfg_dc_shift <= 5'(c.dc_shift);
      vif.cfg_gain <= 16'(c.gain);
      vif.cfg_sat_threshold <= 6'(c.sat_threshold);
      vif.cfg_power_window <= 5'(c.power_window);
      $display("INFO config dc %0d shift %0d gain %0d threshold %0d window %0d", c.dc_enable,
               c.dc_shift, c.gain, c.sat_threshold, c.power_window);
    endfunction

    function void report(string text);
      if (errors < 20) $display("ERROR: %s", text);
      errors++;
    endfunction

    // Compare the output stream in order
    function void compare_samples();
      in_monitor_sample got;
      in_monitor_sample want;
      while (monitor.samples.size() > 0) begin
        got = monitor.samples.pop_front();
        if (expected.size() == 0) begin
          report($sformatf("output sample at cycle %0d with no input", got.cycle));
          continue;
        end
        want = expected.pop_front();
        if (got.y_i != want.y_i || got.y_q != want.y_q || got.tick_last != want.tick_last ||
            (want.tick_last && (got.tag != want.tag || got.tick_saturated != want.tick_saturated)))
          report($sformatf(
                 "sample %0d got (%0d, %0d) last %0d tag %h mark %0d, expected (%0d, %0d) %0d %h %0d",
                 compared,
                 got.y_i,
                 got.y_q,
                 got.tick_last,
                 got.tag,
                 got.tick_saturated,
                 want.y_i,
                 want.y_q,
                 want.tick_last,
                 want.tag,
                 want.tick_saturated
                 ));
        if (want.tick_last) ticks_checked++;
        compared++;
      end
    endfunction

    // Power windows in order; after a restart the first window is found by search
    function void compare_power();
      longint got_power;
      longint got_peak;
      while (monitor.power_updates.size() > 0) begin
        got_power = monitor.power_updates.pop_front();
        got_peak  = monitor.peak_updates.pop_front();
        void'(monitor.update_cycles.pop_front());
        if (restart_search) begin
          pending_power.push_back(got_power);
          pending_peak.push_back(got_peak);
          if (pending_power.size() == 2) begin
            if (!find_restart())
              report($sformatf(
                     "power %0d and %0d after a restart match no window start",
                     pending_power[0],
                     pending_power[1]
                     ));
            restart_search = 0;
          end
          continue;
        end
        if (expected_power.size() == 0) begin
          report($sformatf("power update %0d with no window closed in the model", got_power));
          continue;
        end
        if (got_power != expected_power[0] || got_peak != expected_peak[0])
          report($sformatf(
                 "power %0d peak %0d, expected %0d %0d",
                 got_power,
                 got_peak,
                 expected_power[0],
                 expected_peak[0]
                 ));
        void'(expected_power.pop_front());
        void'(expected_peak.pop_front());
        power_compared++;
      end
    endfunction

    // Try window starts around the restart and keep the one that matches the
    // first two updates, because clamped samples often have equal energy.
    function bit find_restart();
      bmcd_power_model trial;
      int found;
      int closed;
      int last_closing;
      found = -1;
      for (int offset = 0; offset < window_samples.size() && found < 0; offset++) begin
        trial = new();
        trial.set_window(power.window);
        closed = 0;
        for (int i = offset; i < window_samples.size() && closed < 2; i++)
        if (trial.add(window_samples[i].y_i, window_samples[i].y_q)) begin
          if (trial.power_out != pending_power[closed] || trial.peak_out != pending_peak[closed])
            break;
          closed++;
          last_closing = i;
        end
        if (closed == 2) begin
          found = offset;
          rebuild_after_restart(last_closing);
        end
      end
      if (found >= 0) begin
        $display("INFO power window restarted %0d samples after the pulse sample",
                 found - RESTART_SEARCH);
        power_compared += 2;
      end
      return found >= 0;
    endfunction

    function void rebuild_after_restart(int closing);
      power.restart();
      expected_power.delete();
      expected_peak.delete();
      for (int i = closing + 1; i < window_samples.size(); i++)
      if (power.add(window_samples[i].y_i, window_samples[i].y_q)) begin
        expected_power.push_back(power.power_out);
        expected_peak.push_back(power.peak_out);
      end
      window_samples.delete();
    endfunction

    // Window start is searched from RESTART_SEARCH samples before the
    // pulse, with zero samples standing for cycles before the first output.
    function void start_search();
      in_monitor_sample zero;
      restart_search = 1;
      pending_power.delete();
      pending_peak.delete();
      window_samples.delete();
      expected_power.delete();
      expected_peak.delete();
      for (int i = recent.size(); i < RESTART_SEARCH; i++) begin
        zero = new();
        window_samples.push_back(zero);
      end
      foreach (recent[i]) window_samples.push_back(recent[i]);
    endfunction

    function void step(bit reset_request, bit power_restart);
      in_monitor_sample want;
      in_config c;
      bmcd_in_sample result;
      bit valid;
      int x_i;
      int x_q;
      bit last;
      bit [25:0] tag;
      bit clear[COUNTERS];
      int kind;
      cycle++;

      // Sample outputs
      if (in_reset_count >= 2 && (vif.m_valid || vif.stat_power_update))
        report("output valid during reset");
      if (in_reset_count == 0) begin
        monitor.sample(cycle);
        compare_samples();
        compare_power();
        kind = generator.steady_kind();
        for (int k = 0; k < COUNTERS; k++) begin
          counters[k].check_quiet(cycle, monitor.counter[k]);
          counters[k].check_continuous(cycle, monitor.counter[k],
                                       kind == k || (kind == 0 && k == COUNT_OUT_SATURATED));
          counters[k].trim(cycle);
        end
      end

      if (reset_request) begin
        vif.rst_n <= 1'b0;
        vif.s_beam_tvalid <= 1'b0;
        vif.s_beam_tdata <= $urandom;
        vif.tick_last <= 1'b0;
        vif.cfg_power_restart <= 1'b0;
        vif.stat_clear_in_saturated <= 1'b0;
        vif.stat_clear_out_saturated <= 1'b0;
        vif.stat_clear_beam_gaps <= 1'b0;
        if (in_reset_count == 0) begin
          model.reset();
          generator.restart();
          apply_config(generator.new_config());
          expected.delete();
          monitor.samples.delete();
          expected_power.delete();
          expected_peak.delete();
          recent.delete();
          start_search();
          for (int k = 0; k < COUNTERS; k++) counters[k].reset();
        end
        in_reset_count++;
        return;
      end
      vif.rst_n <= 1'b1;
      in_reset_count_was = in_reset_count;
      in_reset_count = 0;

      // Beam sample and tick, valid in the first cycle after reset
      valid = !generator.gap_now() || in_reset_count_was != 0;
      last = (generator.until_tick == 0);
      x_i = generator.rail_value(39 - generator.until_tick);
      x_q = generator.rail_value(39 - generator.until_tick);
      tag = 26'(generator.tick);
      vif.s_beam_tvalid <= valid;
      vif.s_beam_tdata <= {6'($urandom), 10'(x_q), 6'($urandom), 10'(x_i)};
      vif.tick_last <= last;
      vif.tick_tag <= last ? tag : 26'($urandom);
      result = model.step(valid, {6'd0, 10'(x_q), 6'd0, 10'(x_i)}, last, tag);
      if (last) begin
        generator.tick++;
        generator.until_tick = 39;
        generator.plan_tick_window(model.sat_threshold);
        if (result.tick_saturated) tick_marks++;
      end else generator.until_tick--;

      want = new();
      want.y_i = result.y_i;
      want.y_q = result.y_q;
      want.tick_last = last;
      want.tag = tag;
      want.tick_saturated = result.tick_saturated;
      expected.push_back(want);
      if (result.in_saturated) counters[COUNT_IN_SATURATED].events.push_back(cycle);
      if (result.out_saturated) begin
        counters[COUNT_OUT_SATURATED].events.push_back(cycle);
        clamps++;
      end
      if (result.gap) counters[COUNT_BEAM_GAPS].events.push_back(cycle);

      // Power windows over the output stream
      if (power_restart) begin
        c = generator.config_now;
        c.power_window = (generator.pick(0, 4) == 0) ? generator.pick(0, 7) : generator.pick(8, 10);
        vif.cfg_power_window <= 5'(c.power_window);
        power.set_window(c.power_window);
        start_search();
        expected_power.delete();
        expected_peak.delete();
      end
      vif.cfg_power_restart <= power_restart;
      if (restart_search) window_samples.push_back(want);
      recent.push_back(want);
      if (recent.size() > RESTART_SEARCH) void'(recent.pop_front());
      if (!restart_search && power.add(result.y_i, result.y_q)) begin
        expected_power.push_back(power.power_out);
        expected_peak.push_back(power.peak_out);
      end

      // Clear pulses in quiet spans and amid continuous events
      for (int k = 0; k < COUNTERS; k++) clear[k] = 0;
      if (generator.mode == "counters") begin
        if ((generator.phase % 1200) == 450)
          for (int k = 0; k < COUNTERS; k++) clear[k] = $urandom % 2;
        if ((generator.phase % 1200) >= 680 && (generator.phase % 1200) < 860 &&
            (generator.phase % 40) == 0)
          for (int k = 0; k < COUNTERS; k++)
          clear[k] = ($urandom % 2) && (k == generator.continuous_kind() ||
              (generator.continuous_kind() == 0 && k == COUNT_OUT_SATURATED));
      end else if ($urandom % 500 == 0) begin
        for (int k = 0; k < COUNTERS; k++) clear[k] = 1;
      end
      vif.stat_clear_in_saturated <= clear[COUNT_IN_SATURATED];
      vif.stat_clear_out_saturated <= clear[COUNT_OUT_SATURATED];
      vif.stat_clear_beam_gaps <= clear[COUNT_BEAM_GAPS];
      for (int k = 0; k < COUNTERS; k++)
      if (clear[k]) begin
        counters[k].clears.push_back(cycle);
        counters[k].last_clear = cycle;
        if (generator.continuous_kind() == k ||
              (generator.continuous_kind() == 0 && k == COUNT_OUT_SATURATED))
          counters[k].drop_due = cycle + CLEAR_SETTLE;
      end
      generator.phase++;
    endfunction
  endclass

endpackage

module tb_bmcd_in;

  import bmcd_in_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_in_if bus (.clk(clk));

  bmcd_in dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_beam_tvalid(bus.s_beam_tvalid),
      .s_beam_tdata(bus.s_beam_tdata),
      .tick_last(bus.tick_last),
      .tick_tag(bus.tick_tag),
      .cfg_dc_enable(bus.cfg_dc_enable),
      .cfg_dc_shift(bus.cfg_dc_shift),
      .cfg_gain(bus.cfg_gain),
      .cfg_sat_threshold(bus.cfg_sat_threshold),
      .cfg_power_window(bus.cfg_power_window),
      .cfg_power_restart(bus.cfg_power_restart),
      .stat_clear_in_saturated(bus.stat_clear_in_saturated),
      .stat_clear_out_saturated(bus.stat_clear_out_saturated),
      .stat_clear_beam_gaps(bus.stat_clear_beam_gaps),
      .stat_in_saturated(bus.stat_in_saturated),
      .stat_out_saturated(bus.stat_out_saturated),
      .stat_beam_gaps(bus.stat_beam_gaps),
      .stat_power(bus.stat_power),
      .stat_peak(bus.stat_peak),
      .stat_power_update(bus.stat_power_update),
      .m_valid(bus.m_valid),
      .m_data(bus.m_data),
      .m_tick_last(bus.m_tick_last),
      .m_tick_tag(bus.m_tick_tag),
      .m_tick_saturated(bus.m_tick_saturated)
  );

  in_env env;
  string mode;
  int seed;
  int cycles;
  int restarts;
  longint cycle;
  longint reset_at[$];
  longint restart_at[$];
  bit reset_now;
  bit restart_now;
  int counter_checks;
  int counter_errors;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("restarts=%d", restarts)) restarts = 0;
    void'($urandom(seed));
    $display("INFO in bench, mode %s, seed %0d, %0d cycles", mode, seed, cycles);
    if (mode == "reset")
      for (int i = 1; i <= 3; i++) reset_at.push_back(cycles * i / 4 + $urandom % 100);
    for (int i = 1; i <= restarts; i++)
    restart_at.push_back(cycles * i / (restarts + 1) + $urandom % 50);
    bus.rst_n = 1'b0;
    bus.s_beam_tvalid = 1'b0;
    bus.tick_last = 1'b0;
    bus.cfg_power_restart = 1'b0;
    bus.stat_clear_in_saturated = 1'b0;
    bus.stat_clear_out_saturated = 1'b0;
    bus.stat_clear_beam_gaps = 1'b0;
    env = new(bus, mode);
    cycle = 0;
  end

  // Sample and drive on the falling edge, clear of the DUT's rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;
    reset_now = cycle < 4;
    foreach (reset_at[i]) if (cycle >= reset_at[i] && cycle < reset_at[i] + 1 + i) reset_now = 1;
    restart_now = 0;
    foreach (restart_at[i]) if (cycle == restart_at[i]) restart_now = 1;
    env.step(reset_now, restart_now && !reset_now);
    if (cycle % 20000 == 0 && cycle > 0)
      $display(
          "INFO cycle %0d, %0d samples and %0d power windows compared",
          cycle,
          env.compared,
          env.power_compared
      );
    if (env.errors > 30) $fatal(1, "in: too many errors");
    if (cycle >= cycles) begin
      counter_checks = 0;
      counter_errors = 0;
      foreach (env.counters[k]) begin
        counter_checks += env.counters[k].checks;
        counter_errors += env.counters[k].errors;
        $display("MEASURE in_%s_clear_drops %0d", env.counters[k].name, env.counters[k].drops);
      end
      $display("MEASURE in_samples_compared %0d", env.compared);
      $display("MEASURE in_ticks_checked %0d", env.ticks_checked);
      $display("MEASURE in_tick_marks %0d", env.tick_marks);
      $display("MEASURE in_clamped_samples %0d", env.clamps);
      $display("MEASURE in_power_windows_compared %0d", env.power_compared);
      $display("MEASURE in_counter_checks %0d", counter_checks);
      if (env.errors + counter_errors != 0)
        $fatal(1, "in: %0d errors", env.errors + counter_errors);
      if (env.compared < cycles / 2) $fatal(1, "in: only %0d samples compared", env.compared);
      if (env.power_compared == 0) $fatal(1, "in: no power window compared");
      if (mode == "counters" && counter_checks == 0) $fatal(1, "in: no counter check ran");
      $display("TEST PASSED");
      $finish;
    end
    if (cycle > cycles + 1000) $fatal(1, "in: watchdog at cycle %0d", cycle);
  end

endmodule
