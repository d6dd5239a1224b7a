// FFT unit testbench

interface bmcd_fft_if (
    input logic clk
);
  logic        rst_n;
  logic        s_valid;
  logic        s_first;
  logic [35:0] s_data_a;
  logic [35:0] s_data_b;
  logic [25:0] s_tag;
  logic        s_saturated;
  logic        s_coef_error;
  logic [63:0] slot_idle;
  logic        m_valid;
  logic        m_first;
  logic [ 5:0] m_bin_a;
  logic [35:0] m_data_a;
  logic [ 5:0] m_bin_b;
  logic [35:0] m_data_b;
  logic [25:0] m_tag;
  logic        m_saturated;
  logic        m_coef_error;
  logic        m_hold_a;
  logic        m_hold_b;
endinterface

package bmcd_fft_tb_pkg;

  import bmcd_model_pkg::*;

  localparam int POINTS = 64;
  localparam int PAIRS = 32;
  localparam int FULL = 131071;
  localparam int MOST_NEGATIVE = -131072;
  localparam real PI = 3.14159265358979323846;

  class fft_tick;
    int u_re[POINTS];
    int u_im[POINTS];
    bit [25:0] tag;
    bit saturated;
    bit coef_error;
    int gap;
    int number;
    bit cut;
    int x_re[POINTS];
    int x_im[POINTS];
    longint start_cycle;
  endclass

  // Stimulus ticks by test mode
  class fft_generator;
    string mode;
    int count;
    int tone_bin;
    int tone_sign;
    bit [25:0] tag;

    function new(string mode);
      this.mode = mode;
      count = 0;
      tone_bin = 0;
      tone_sign = 0;
      tag = 26'($urandom);
    endfunction

    function int pick(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction

    function int corner_value();
      case ($urandom % 6)
        0: return MOST_NEGATIVE;
        1: return FULL;
        2: return MOST_NEGATIVE + 1;
        3: return 0;
        4: return pick(-3, 3);
        default: return pick(MOST_NEGATIVE, FULL);
      endcase
    endfunction

    // Full-scale tone, both signs and a quarter-bin offset in phase
    function void fill_tone(fft_tick tick);
      real amplitude;
      real phase;
      amplitude = tone_sign[0] ? 131071.0 : 131072.0;
      phase = tone_sign[1] ? PI / 4.0 : 0.0;
      for (int r = 0; r < POINTS; r++) begin
        tick.u_re[r] = int'(bmcd_sat(
            longint'(bmcd_fft_model::bmcd_round_real(
                amplitude * $cos(2.0 * PI * tone_bin * r / POINTS + phase)
            )),
            18
        ));
        tick.u_im[r] = int'(bmcd_sat(
            longint'(bmcd_fft_model::bmcd_round_real(
                amplitude * $sin(2.0 * PI * tone_bin * r / POINTS + phase)
            )),
            18
        ));
      end
      tone_sign++;
      if (tone_sign == 4) begin
        tone_sign = 0;
        tone_bin  = (tone_bin + 1) % POINTS;
      end
    endfunction

    // Single points at -2^17 that meet the -j rotation and the twiddles
    function void fill_corner(fft_tick tick);
      int style;
      style = count % 4;
      for (int r = 0; r < POINTS; r++) begin
        tick.u_re[r] = 0;
        tick.u_im[r] = 0;
      end
      case (style)
        0: begin
          for (int r = 0; r < POINTS; r++) begin
            tick.u_re[r] = corner_value();
            tick.u_im[r] = corner_value();
          end
        end
        1: begin
          for (int r = 0; r < POINTS; r++) begin
            tick.u_re[r] = (r % 2 == 0) ? MOST_NEGATIVE : FULL;
            tick.u_im[r] = ((r / 16) % 2 == 0) ? MOST_NEGATIVE : FULL;
          end
        end
        2: begin
          for (int r = 0; r < POINTS; r++) begin
            tick.u_re[r] = ($urandom % 2) ? MOST_NEGATIVE : FULL;
            tick.u_im[r] = ($urandom % 2) ? MOST_NEGATIVE : FULL;
          end
        end
        default: begin
          for (int r = 0; r < POINTS; r++) begin
            tick.u_re[r] = (r >= 48 || (r % 16) >= 12 || (r % 4) == 3) ? MOST_NEGATIVE :
                pick(-2, 2);
            tick.u_im[r] = (r < 16) ? FULL : MOST_NEGATIVE;
          end
        end
      endcase
    endfunction

    function fft_tick next();
      fft_tick tick;
      tick = new();
      case (mode)
        "tones":   fill_tone(tick);
        "corners": fill_corner(tick);
        default: begin
          for (int r = 0; r < POINTS; r++) begin
            tick.u_re[r] = pick(MOST_NEGATIVE, FULL);
            tick.u_im[r] = pick(MOST_NEGATIVE, FULL);
          end
        end
      endcase
      tick.tag = tag;
      tag = 26'($urandom);
      tick.saturated = 1'($urandom);
      tick.coef_error = 1'($urandom);
      tick.gap = (mode == "gaps" || $urandom % 4 == 0) ? pick(40, 90) : 40;
      tick.number = count;
      count++;
      return tick;
    endfunction
  endclass

  // Drives 32-cycle ticks at least 40 cycles apart
  class fft_driver;
    virtual bmcd_fft_if vif;
    fft_tick current;
    int position;
    fft_tick sent[$];
    longint cycle;
    bit tail_through_reset;
    bit tail_then_next;
    int tail_beats;

    function new(virtual bmcd_fft_if vif);
      this.vif = vif;
      position = -1;
      cycle = 0;
      tail_beats = 0;
    endfunction

    function void idle();
      vif.s_valid  <= 1'b0;
      vif.s_first  <= 1'b0;
      vif.s_data_a <= 36'($urandom);
      vif.s_data_b <= 36'($urandom);
    endfunction

    function void abort();
      position = -1;
      current  = null;
    endfunction

    function void take(fft_generator generator);
      current  = generator.next();
      position = 0;
    endfunction

    function void drive_beat(bit first);
      vif.s_valid <= 1'b1;
      vif.s_first <= first;
      vif.s_data_a <= {18'(current.u_im[position]), 18'(current.u_re[position])};
      vif.s_data_b <= {18'(current.u_im[position+PAIRS]), 18'(current.u_re[position+PAIRS])};
      vif.s_tag <= current.tag;
      vif.s_saturated <= current.saturated;
      vif.s_coef_error <= current.coef_error;
    endfunction

    // Rest of a tick cut by reset, sent on as if its source had not been reset
    function void drive_tail(bit in_reset);
      if (in_reset && !tail_through_reset) begin
        idle();
        return;
      end
      if (position < PAIRS) begin
        drive_beat(in_reset && position == 0);
        if (!in_reset) tail_beats++;
      end else idle();
      position++;
      if (position >= (tail_then_next ? PAIRS : current.gap)) current = null;
    endfunction

    // One clock edge, with a new tick taken from the generator when due
    function void drive(fft_generator generator, bit in_reset);
      cycle++;
      if (current != null && current.cut) begin
        drive_tail(in_reset);
        return;
      end
      if (in_reset) begin
        idle();
        return;
      end
      if (current == null) take(generator);
      if (position < PAIRS) begin
        if (position == 0) begin
          current.start_cycle = cycle;
          sent.push_back(current);
        end
        drive_beat(position == 0);
      end else begin
        idle();
        vif.s_tag <= 26'($urandom);
        vif.s_saturated <= 1'($urandom);
        vif.s_coef_error <= 1'($urandom);
      end
      position++;
      if (position >= current.gap) current = null;
    endfunction
  endclass

  // Collects the bins of one tick
  class fft_result;
    int x_re[POINTS];
    int x_im[POINTS];
    bit seen[POINTS];
    bit held[POINTS];
    bit [25:0] tag;
    bit saturated;
    bit coef_error;
    int pairs;
    longint first_cycle;
  endclass

  class fft_monitor;
    virtual bmcd_fft_if vif;
    fft_result current;
    fft_result done[$];
    int errors;
    bit [63:0] idle_before;
    bit [63:0] unit_idle;
    bit unit_seen;
    bit [2:0] unit_tick;
    int held_points;

    function new(virtual bmcd_fft_if vif);
      this.vif = vif;
      errors   = 0;
      held_points = 0;
      forget_units();
    endfunction

    function void forget_units();
      unit_seen = 0;
      unit_tick = 0;
      unit_idle = '0;
    endfunction

    // A bin is held when its slot was idle before the unit's first tick and is idle now
    function void take(fft_result result, logic [5:0] bin, logic [35:0] data, logic hold);
      bit expected;
      if (result.seen[bin]) begin
        $display("ERROR: bin %0d presented twice in one tick", bin);
        errors++;
      end
      expected = unit_idle[bin] & idle_before[bin];
      if (hold !== expected) begin
        $display("ERROR: bin %0d hold %0d, expected %0d", bin, hold, expected);
        errors++;
      end
      result.seen[bin] = 1;
      result.held[bin] = expected;
      if (expected) held_points++;
      result.x_re[bin] = bmcd_sext(data[17:0], 18);
      result.x_im[bin] = bmcd_sext(data[35:18], 18);
    endfunction

    function void sample (longint cycle);
      if (!vif.m_valid) return;
      if (vif.m_first) begin
        if (current != null) begin
          $display("ERROR: new tick after %0d pairs of the previous one", current.pairs);
          errors++;
        end
        current = new();
        if (unit_seen && (vif.m_tag[2:0] == 3'd0 || vif.m_tag[2:0] <= unit_tick))
          unit_idle = idle_before;
        unit_seen = 1;
        unit_tick = vif.m_tag[2:0];
        current.tag = vif.m_tag;
        current.saturated = vif.m_saturated;
        current.coef_error = vif.m_coef_error;
        current.first_cycle = cycle;
      end else if (current == null) begin
        $display("ERROR: output pair without a first pair at cycle %0d", cycle);
        errors++;
        return;
      end
      if (vif.m_tag != current.tag || vif.m_saturated != current.saturated ||
          vif.m_coef_error != current.coef_error) begin
        $display("ERROR: tag or flags change inside a tick at cycle %0d", cycle);
        errors++;
      end
      take(current, vif.m_bin_a, vif.m_data_a, vif.m_hold_a);
      take(current, vif.m_bin_b, vif.m_data_b, vif.m_hold_b);
      current.pairs++;
      if (current.pairs == PAIRS) begin
        done.push_back(current);
        current = null;
      end
    endfunction

    function void flush();
      current = null;
      done.delete();
      forget_units();
    endfunction
  endclass

  // Expected ticks from the model, compared in order
  class fft_scoreboard;
    bmcd_fft_model model;
    fft_tick expected[$];
    longint latency;
    int compared;
    int errors;
    int worst_errors_shown;
    bit cut_tags[bit [25:0]];

    function new();
      model = new();
      latency = -1;
      compared = 0;
      errors = 0;
    endfunction

    function void expect_tick(fft_tick tick);
      model.run(tick.u_re, tick.u_im);
      for (int k = 0; k < POINTS; k++) begin
        tick.x_re[k] = model.x_re[k];
        tick.x_im[k] = model.x_im[k];
      end
      expected.push_back(tick);
    endfunction

    function void compare(fft_result result);
      fft_tick tick;
      if (cut_tags.exists(result.tag)) begin
        $display("ERROR: output for tick %h, which reset cut", result.tag);
        errors++;
        return;
      end
      if (expected.size() == 0) begin
        $display("ERROR: output tick with tag %h that was never sent", result.tag);
        errors++;
        return;
      end
      tick = expected.pop_front();
      if (latency < 0) latency = result.first_cycle - tick.start_cycle;
      else if (result.first_cycle - tick.start_cycle != latency) begin
        $display("ERROR: latency %0d, earlier %0d", result.first_cycle - tick.start_cycle, latency);
        errors++;
      end
      if (result.tag != tick.tag || result.saturated != tick.saturated ||
          result.coef_error != tick.coef_error) begin
        $display("ERROR: tick %0d tag %h sat %0d coef %0d, expected %h %0d %0d", compared,
                 result.tag, result.saturated, result.coef_error, tick.tag, tick.saturated,
                 tick.coef_error);
        errors++;
      end
      for (int k = 0; k < POINTS; k++) begin
        if (!result.seen[k]) begin
          $display("ERROR: tick %0d bin %0d missing", compared, k);
          errors++;
        end else if (result.held[k]) begin
          continue;
        end else if (result.x_re[k] != tick.x_re[k] || result.x_im[k] != tick.x_im[k]) begin
          if (worst_errors_shown < 20)
            $display(
                "ERROR: tick %0d bin %0d got (%0d, %0d), expected (%0d, %0d)",
                compared,
                k,
                result.x_re[k],
                result.x_im[k],
                tick.x_re[k],
                tick.x_im[k]
            );
          worst_errors_shown++;
          errors++;
        end
      end
      compared++;
    endfunction
  endclass

  class fft_env;
    virtual bmcd_fft_if vif;
    fft_generator generator;
    fft_driver driver;
    fft_monitor monitor;
    fft_scoreboard scoreboard;
    longint cycle;
    int reset_cycles;
    int in_reset_count;
    int cut_tick[$];
    int cut_position[$];
    int cut_length[$];
    bit cut_through[$];
    int cuts_done;
    int cut_left;
    string tail_next;
    string mode;
    bit [63:0] idle;

    function new(virtual bmcd_fft_if vif, string mode);
      this.vif = vif;
      this.mode = mode;
      idle = '0;
      cuts_done = 0;
      cut_left = 0;
      generator = new(mode);
      driver = new(vif);
      monitor = new(vif);
      scoreboard = new();
      cycle = 0;
      in_reset_count = 1;
    endfunction

    // Reset cuts at chosen ticks, spread over the run
    function void plan_cuts(int count, int ticks, string next_style);
      int length;
      bit through;
      tail_next = next_style;
      for (int i = 1; i <= count; i++) begin
        length  = 1 + int'($urandom % 6);
        through = 1'($urandom);
        cut_tick.push_back(ticks * i / (count + 1) + int'($urandom % 4));
        cut_length.push_back(length);
        cut_through.push_back(through);
        cut_position.push_back(
            through ? int'($urandom % (PAIRS - length)) : int'($urandom % PAIRS));
      end
    endfunction

    // Assert reset when the planned tick reaches its cut position
    function bit cut_reset();
      fft_tick tick;
      if (cut_left > 0) begin
        cut_left--;
        return 1;
      end
      if (cut_tick.size() == 0) return 0;
      if (driver.current == null) driver.take(generator);
      tick = driver.current;
      if (tick.cut || tick.number != cut_tick[0] || driver.position != cut_position[0]) return 0;
      tick.cut = 1;
      scoreboard.cut_tags[tick.tag] = 1;
      driver.tail_through_reset = cut_through[0];
      driver.tail_then_next = (tail_next == "next") || (tail_next == "mixed" && $urandom % 2 == 0);
      cut_left = cut_length[0] - 1;
      $display("INFO cut tick %0d (tag %h) at pair %0d by %0d reset cycles, tail %0s reset, %0s",
               tick.number, tick.tag, cut_position[0], cut_length[0],
               cut_through[0] ? "driven through" : "held over",
               driver.tail_then_next ? "next tick right after it" : "next tick at its gap");
      void'(cut_tick.pop_front());
      void'(cut_position.pop_front());
      void'(cut_length.pop_front());
      void'(cut_through.pop_front());
      cuts_done++;
      return 1;
    endfunction

    // Called at every falling edge
    function void step(bit reset_request);
      cycle++;
      if (!reset_request && cut_reset()) reset_request = 1;

      // Sample outputs
      if (in_reset_count >= 2 && vif.m_valid) begin
        $display("ERROR: m_valid during reset at cycle %0d", cycle);
        monitor.errors++;
      end
      monitor.idle_before = idle;
      if (in_reset_count == 0) monitor.sample(cycle);
      while (monitor.done.size() > 0) scoreboard.compare(monitor.done.pop_front());

      // Drive inputs for the coming edge
      if (reset_request) begin
        vif.rst_n <= 1'b0;
        if (in_reset_count == 0) begin
          if (driver.current == null || !driver.current.cut) driver.abort();
          monitor.flush();
          scoreboard.expected.delete();
          driver.sent.delete();
        end
        in_reset_count++;
      end else begin
        vif.rst_n <= 1'b1;
        in_reset_count = 0;
      end
      driver.drive(generator, reset_request);
      while (driver.sent.size() > 0) scoreboard.expect_tick(driver.sent.pop_front());

      // Change the idle slots now and then, and flip single slots in between
      if (mode == "idle") begin
        if ($urandom % 97 == 0) begin
          for (int k = 0; k < POINTS; k++) idle[k] = ($urandom % 4 != 0);
        end else if ($urandom % 7 == 0) begin
          idle[$urandom % POINTS] ^= 1'b1;
        end
      end
      vif.slot_idle <= idle;
    endfunction
  endclass

endpackage

module tb_bmcd_fft;

  import bmcd_fft_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_fft_if bus (.clk(clk));

  bmcd_fft dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_valid(bus.s_valid),
      .s_first(bus.s_first),
      .s_data_a(bus.s_data_a),
      .s_data_b(bus.s_data_b),
      .s_tag(bus.s_tag),
      .s_saturated(bus.s_saturated),
      .s_coef_error(bus.s_coef_error),
      .slot_idle(bus.slot_idle),
      .m_valid(bus.m_valid),
      .m_first(bus.m_first),
      .m_bin_a(bus.m_bin_a),
      .m_data_a(bus.m_data_a),
      .m_bin_b(bus.m_bin_b),
      .m_data_b(bus.m_data_b),
      .m_tag(bus.m_tag),
      .m_saturated(bus.m_saturated),
      .m_coef_error(bus.m_coef_error),
      .m_hold_a(bus.m_hold_a),
      .m_hold_b(bus.m_hold_b)
  );

  fft_env env;
  string mode;
  int seed;
  int ticks;
  int reset_at;
  int reset_length;
  int cuts;
  string tail_next;
  longint cycle;
  longint watchdog;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 400;
    if (!$value$plusargs("cuts=%d", cuts)) cuts = 4;
    if (!$value$plusargs("tail_next=%s", tail_next)) tail_next = "mixed";
    if (!(mode inside {"random", "tones", "corners", "gaps", "reset", "reset_tail", "idle"}))
      $fatal(1, "fft: unknown mode %s", mode);
    if (!(tail_next inside {"gap", "next", "mixed"}))
      $fatal(1, "fft: unknown tail_next %s", tail_next);
    void'($urandom(seed));
    reset_at = (mode == "reset") ? 40 * (ticks / 3) + int'($urandom % 40) : -1;
    reset_length = 1 + int'($urandom % 6);
    watchdog = longint'(ticks) * 100 + 2000;
    $display("INFO fft bench, mode %s, seed %0d, %0d ticks", mode, seed, ticks);
    env = new(bus, mode);
    if (mode == "reset_tail") env.plan_cuts(cuts, ticks, tail_next);
    bus.rst_n = 1'b0;
    bus.s_valid = 1'b0;
    bus.s_first = 1'b0;
    bus.slot_idle = '0;
    cycle = 0;
  end

  // Reset for 4 cycles, then traffic from the first cycle after it
  // Sample and drive on the falling edge, clear of the DUT's rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;
    env.step(cycle < 4 || (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + reset_length));
    if (cycle % 4000 == 0 && cycle > 0)
      $display("INFO cycle %0d, %0d ticks compared", cycle, env.scoreboard.compared);
    if (env.scoreboard.compared >= ticks) begin
      if (env.scoreboard.errors + env.monitor.errors != 0)
        $fatal(1, "fft: %0d errors", env.scoreboard.errors + env.monitor.errors);
      if (mode == "reset_tail" && (env.cuts_done != cuts || env.driver.tail_beats == 0))
        $fatal(
            1,
            "fft: %0d of %0d cuts made, %0d tail beats driven",
            env.cuts_done,
            cuts,
            env.driver.tail_beats
        );
      $display("MEASURE fft_latency_cycles %0d", env.scoreboard.latency);
      $display("MEASURE fft_ticks_compared %0d", env.scoreboard.compared);
      if (mode == "idle") begin
        $display("MEASURE fft_held_points %0d", env.monitor.held_points);
        if (env.monitor.held_points == 0) $fatal(1, "fft: no point was held");
      end
      if (mode == "reset_tail") begin
        $display("MEASURE fft_cut_ticks %0d", env.cuts_done);
        $display("MEASURE fft_tail_beats %0d", env.driver.tail_beats);
      end
      $display("TEST PASSED");
      $finish;
    end
    if (env.scoreboard.errors + env.monitor.errors > 50) $fatal(1, "fft: too many errors");
    if (cycle > watchdog)
      $fatal(1, "fft: watchdog at cycle %0d, %0d ticks compared", cycle, env.scoreboard.compared);
  end

endmodule
