// Plan smoke bench

// One plan bank image with its frame settings
class bmcd_plan_image;
  logic [31:0] entry[2048];
  bit bad[2048];
  int n_ts;
  int l_ts;

  function new(int n_ts, int l_ts);
    this.n_ts = n_ts;
    this.l_ts = l_ts;
    foreach (entry[i]) begin
      entry[i] = 32'h0;
      bad[i]   = 1'b0;
    end
  endfunction

  function bmcd_plan_image copy();
    copy = new(n_ts, l_ts);
    for (int i = 0; i < 2048; i++) begin
      copy.entry[i] = entry[i];
      copy.bad[i]   = bad[i];
    end
  endfunction

  function void set(int ts, int slot, logic [31:0] value);
    entry[ts*64+slot] = value;
  endfunction
endclass

// One frame as the bench's time base ran it
class bmcd_plan_frame;
  int number;
  longint start;
  bmcd_plan_image plan;
  int n_ts;
  int l_ts;
  longint cut_pulse;
  longint relock_pulse;

  function new(int number, longint start, bmcd_plan_image plan, int n_ts, int l_ts);
    this.number = number;
    this.start = start;
    this.plan = plan;
    this.n_ts = n_ts;
    this.l_ts = l_ts;
    cut_pulse = -1;
    relock_pulse = -1;
  endfunction
endclass

// Commit rules of the plan description
class bmcd_plan_rules;
  bit build_a;
  int delay[3];
  int monitor_tail;

  function new(bit build_a, int delay_0, int delay_1, int delay_2, int monitor_tail);
    this.build_a = build_a;
    delay = '{delay_0, delay_1, delay_2};
    this.monitor_tail = monitor_tail;
  endfunction

  function int period(int rate);
    return 2 << rate;
  endfunction

  function int chain_delay(int rate);
    return rate == 0 ? delay[0] : rate == 1 ? delay[1] : delay[2];
  endfunction

  function int length_ticks(logic [31:0] e);
    return (int'(e[13:6]) + 1) * period(int'(e[3:2]));
  endfunction

  // Build A data bursts send 24 preamble and 32 unique-word symbols before the data
  function bit preamble_burst(logic [31:0] e);
    return build_a && e[1:0] == 2'd1;
  endfunction

  function int air_ticks(logic [31:0] e);
    return length_ticks(e) + (preamble_burst(e) ? 56 * period(int'(e[3:2])) : 0);
  endfunction

  // Room a burst needs in its time slot, 4 more symbols for a late build A terminal
  function int fit_ticks(logic [31:0] e);
    return air_ticks(e) + (preamble_burst(e) ? 4 * period(int'(e[3:2])) : 0);
  endfunction

  // Switch-over rule of slot processing, from the old burst's last on-time symbol
  function int guard_ticks(int old_rate, bit old_acq, int new_rate, int lead);
    int fill_old;
    int fill_new;
    fill_old = chain_delay(old_rate) - 12;
    fill_new = chain_delay(new_rate) - 12;
    return (old_acq ? 8 : 16) * period(
        old_rate
    ) + fill_old + 13 + lead * period(
        new_rate
    ) + 8 * ((fill_new - 12 + 7) / 8);
  endfunction

  // Rate guard and build A gap between two bursts of one slot, gap from the first free tick
  function bit [4:0] pair_fault(logic [31:0] old_entry, logic [31:0] new_entry, int gap);
    int old_rate;
    int new_rate;
    int lead;
    int longest;
    bit gap_short;
    bit [4:0] fault;
    old_rate = int'(old_entry[3:2]);
    new_rate = int'(new_entry[3:2]);
    lead = (build_a && new_entry[1:0] == 2'd1) ? 4 : 8;
    longest = period(old_rate > new_rate ? old_rate : new_rate);
    gap_short = build_a && gap < 8 * longest;
    fault = 5'd0;
    if (old_rate != new_rate) begin
      if (gap + period(
              old_rate
          ) < guard_ticks(
              old_rate, old_entry[1:0] == 2'd3, new_rate, lead
          ) || gap_short)
        fault[3] = 1'b1;
    end else if (gap_short) begin
      fault[4] = 1'b1;
    end
    return fault;
  endfunction

  function bit is_monitor(logic [31:0] e);
    return e[1:0] == 2'd2 || e[1:0] == 2'd3;
  endfunction

  // Ticks a window runs past the burst's end
  function int window_after(logic [31:0] e);
    return (e[1:0] == 2'd3) ? (16 << e[3:2]) + monitor_tail : monitor_tail;
  endfunction

  function bit spills(logic [31:0] e, int l_ts);
    return length_ticks(e) + window_after(e) > 8 * l_ts;
  endfunction

  // Window from 8 symbols before the start, longer than a frame of one time slot
  function bit outlasts_frame(logic [31:0] e, int l_ts);
    return 8 * period(int'(e[3:2])) + length_ticks(e) + window_after(e) > 8 * l_ts;
  endfunction

  // Entry that the checker treats as a burst
  function bit usable(bmcd_plan_image p, int ts, int slot);
    logic [31:0] e;
    e = p.entry[ts*64+slot];
    if (p.bad[ts*64+slot] || e[31:26] != 0 || e[1:0] == 2'd0) return 0;
    return e[3:2] != 2'd3 && e[5:4] <= 2'd1 && fit_ticks(e) <= 8 * p.l_ts;
  endfunction

  // Monitor demand per time slot number with the plan's own wrap, and the
  // windows that touch the edge time slots through the wrap alone
  function void demand_of(bmcd_plan_image p, output int demand[32], output int spill,
                          output int reach, output int spill_only, output int reach_only);
    int n;
    n = p.n_ts;
    foreach (demand[t]) demand[t] = 0;
    spill = 0;
    reach = 0;
    spill_only = 0;
    reach_only = 0;
    for (int t = 0; t < n; t++)
    for (int s = 0; s < 64; s++) begin
      bit touched[32];
      bit spilling;
      logic [31:0] e;
      e = p.entry[t*64+s];
      if (!usable(p, t, s) || !is_monitor(e)) continue;
      spilling = spills(e, p.l_ts);
      foreach (touched[i]) touched[i] = 0;
      touched[t] = 1;
      touched[(t+n-1)%n] = 1;
      if (spilling) touched[(t+1)%n] = 1;
      foreach (touched[i]) if (touched[i]) demand[i]++;
      if (n == 1 && outlasts_frame(e, p.l_ts)) demand[0]++;
      if (t == n - 1 && spilling) begin
        spill++;
        if (t != 0 && (t + n - 1) % n != 0) spill_only++;
      end
      if (t == 0) begin
        reach++;
        if (n - 1 != 0 && !(spilling && n - 1 == 1)) reach_only++;
      end
    end
  endfunction

  // Last or first burst of one slot as time slot index, or -1
  function int slot_burst(bmcd_plan_image p, int slot, bit last);
    int found;
    found = -1;
    for (int t = 0; t < p.n_ts; t++) if (usable(p, t, slot) && (last || found < 0)) found = t;
    return found;
  endfunction

  // Keep the entry at fault that comes first in reading order, slot by slot
  function void note_fault(inout int first_entry, input int ts, input int slot);
    if (first_entry < 0 || slot * 32 + ts < (first_entry % 64) * 32 + first_entry / 64)
      first_entry = ts * 64 + slot;
  endfunction

  // Commit check from the plan description
  // A pair fault names its later burst, or the slot's entry in the last time
  // slot for a pair across the frame edge. A monitor overload alone names entry 0.
  function bit [4:0] model_check(bmcd_plan_image p, bmcd_plan_image active, output int first_entry);
    bit [4:0] cause;
    int n;
    int ts_ticks;
    int demand[32];
    int spill;
    int reach;
    int spill_only;
    int reach_only;
    int active_demand[32];
    int active_spill;
    int active_reach;
    int active_spill_only;
    int active_reach_only;
    bit [4:0] pair;
    cause = 5'd0;
    first_entry = -1;
    n = p.n_ts;
    ts_ticks = 8 * p.l_ts;

    // Fields and SECDED
    for (int s = 0; s < 64; s++)
    for (int t = 0; t < n; t++) begin
      logic [31:0] e;
      e = p.entry[t*64+s];
      if (p.bad[t*64+s]) begin
        cause[1] = 1'b1;
        note_fault(first_entry, t, s);
      end else if (e[31:26] != 0 || (e[1:0] != 0 && (e[3:2] == 2'd3 || e[5:4] > 2'd1 || fit_ticks(
              e
          ) > ts_ticks))) begin
        cause[0] = 1'b1;
        note_fault(first_entry, t, s);
      end
    end

    // Monitor demand, own wrap and the edge with the active plan
    demand_of(p, demand, spill, reach, spill_only, reach_only);
    for (int t = 0; t < n; t++) if (demand[t] > 8) cause[2] = 1'b1;
    if (active != null) begin
      demand_of(active, active_demand, active_spill, active_reach, active_spill_only,
                active_reach_only);
      if (demand[0] - spill_only + active_spill > 8) cause[2] = 1'b1;
      if (active_demand[active.n_ts-1] - active_reach_only + reach > 8) cause[2] = 1'b1;
    end

    // Consecutive bursts of each slot, across the frame edge too
    for (int s = 0; s < 64; s++) begin
      int previous;
      int first;
      int last;
      previous = -1;
      for (int t = 0; t < n; t++) begin
        if (!usable(p, t, s)) continue;
        if (previous >= 0) begin
          pair = pair_fault(
              p.entry[previous*64+s],
              p.entry[t*64+s],
              t * ts_ticks - (previous * ts_ticks + air_ticks(
                  p.entry[previous*64+s]))
          );
          cause |= pair;
          if (pair != 0) note_fault(first_entry, t, s);
        end
        previous = t;
      end
      first = slot_burst(p, s, 0);
      last  = slot_burst(p, s, 1);
      if (first < 0) continue;
      pair = pair_fault(
          p.entry[last*64+s],
          p.entry[first*64+s],
          n * ts_ticks - (last * ts_ticks + air_ticks(
              p.entry[last*64+s])) + first * ts_ticks
      );
      if (active != null) begin
        int active_last;
        active_last = slot_burst(active, s, 1);
        if (active_last >= 0)
          pair |= pair_fault(
              active.entry[active_last*64+s],
              p.entry[first*64+s],
              8 * active.l_ts * (active.n_ts - active_last) - air_ticks(
                  active.entry[active_last*64+s]) + first * ts_ticks
          );
      end
      cause |= pair;
      if (pair != 0) note_fault(first_entry, n - 1, s);
    end
    if (first_entry < 0) first_entry = 0;
    return cause;
  endfunction

endclass

module tb_bmcd_plan #(
    parameter int BUILD_A = 0
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam int WATCHDOG = 3_000_000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        frame_strobe;
  logic        auto_strobe = 1'b0;
  logic        manual_strobe = 1'b0;
  logic        tick_last;
  logic [25:0] tick_tag;
  logic        desc_valid;
  logic [67:0] desc;
  logic        frame_relock;
  logic        frame_start;
  logic [ 7:0] frame_number;
  logic [71:0] frame_lengths;
  logic [63:0] plan_slot_enable;
  logic [63:0] plan_slot_enable_early;
  logic [ 5:0] cfg_n_ts = 6'd16;
  logic [ 9:0] cfg_l_ts = 10'd64;
  logic        commit_request = 1'b0;
  logic        shadow_bank;
  logic        issue_bank;
  logic        issue_req;
  logic [10:0] issue_address;
  logic [31:0] issue_data;
  logic        issue_error;
  logic        check_req;
  logic [10:0] check_address;
  logic        check_grant;
  logic [31:0] check_data;
  logic        check_error;
  logic        status_pending;
  logic        status_passed;
  logic        status_locked;
  logic        status_taken;
  logic        status_erasing;
  logic        status_time_locked;
  logic        status_missed;
  logic [ 7:0] status_frame;
  logic [ 4:0] status_ts;
  logic [ 5:0] status_n_ts;
  logic [ 9:0] status_l_ts;
  logic [ 4:0] status_reject_cause;
  logic [10:0] status_reject_entry;
  logic        event_missing;
  logic        event_early;
  logic        event_late;
  logic        event_commit_done;
  logic        event_commit_rejected;
  logic        event_descriptor;
  logic        event_erasure;

  always #1 clk = ~clk;

  bmcd_plan #(
      .BUILD_A(BUILD_A)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_strobe          (frame_strobe),
      .tick_last             (tick_last),
      .tick_tag              (tick_tag),
      .desc_valid            (desc_valid),
      .desc                  (desc),
      .frame_relock          (frame_relock),
      .frame_start           (frame_start),
      .frame_number          (frame_number),
      .unit_start            (),
      .frame_lengths         (frame_lengths),
      .plan_slot_enable      (plan_slot_enable),
      .plan_slot_enable_early(plan_slot_enable_early),
      .cfg_n_ts              (cfg_n_ts),
      .cfg_l_ts              (cfg_l_ts),
      .commit_request        (commit_request),
      .shadow_bank           (shadow_bank),
      .issue_bank            (issue_bank),
      .issue_req             (issue_req),
      .issue_address         (issue_address),
      .issue_data            (issue_data),
      .issue_error           (issue_error),
      .check_req             (check_req),
      .check_address         (check_address),
      .check_grant           (check_grant),
      .check_data            (check_data),
      .check_error           (check_error),
      .status_pending        (status_pending),
      .status_passed         (status_passed),
      .status_locked         (status_locked),
      .status_taken          (status_taken),
      .status_erasing        (status_erasing),
      .status_time_locked    (status_time_locked),
      .status_missed         (status_missed),
      .status_frame          (status_frame),
      .status_ts             (status_ts),
      .status_n_ts           (status_n_ts),
      .status_l_ts           (status_l_ts),
      .status_reject_cause   (status_reject_cause),
      .status_reject_entry   (status_reject_entry),
      .event_missing         (event_missing),
      .event_early           (event_early),
      .event_late            (event_late),
      .event_commit_done     (event_commit_done),
      .event_commit_rejected (event_commit_rejected),
      .event_descriptor      (event_descriptor),
      .event_erasure         (event_erasure)
  );

  // Plan banks with a three-cycle read
  // Grant mode 0 grants three checker requests in four at random, 1 grants
  // every request and 2 holds the checker off.
  logic [31:0] bank              [2] [2048];
  logic        bank_bad          [2] [2048];
  logic [32:0] issue_pipe        [3];
  logic [32:0] check_pipe        [3];
  int          grant_mode = 0;
  logic        grant_coin = 1'b0;

  always @(posedge clk) grant_coin <= $urandom_range(3) != 0;

  assign check_grant = check_req & ((grant_mode == 1) | ((grant_mode == 0) & grant_coin));
  assign issue_data  = issue_pipe[2][31:0];
  assign issue_error = issue_pipe[2][32];
  assign check_data  = check_pipe[2][31:0];
  assign check_error = check_pipe[2][32];

  always_ff @(posedge clk) begin
    issue_pipe[0] <= issue_req ? {bank_bad[issue_bank][issue_address], bank[issue_bank][issue_address]} : 33'h0;
    check_pipe[0] <= (check_req & check_grant) ?
        {bank_bad[shadow_bank][check_address], bank[shadow_bank][check_address]} : 33'h0;
    for (int stage = 1; stage < 3; stage++) begin
      issue_pipe[stage] <= issue_pipe[stage-1];
      check_pipe[stage] <= check_pipe[stage-1];
    end
  end

  longint cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void error(string text);
    errors++;
    if (errors < 40) $display("ERROR: cycle %0d %s", cycle, text);
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  // Entry and rule helpers
  function automatic logic [31:0] entry(int kind, int rate, int modulation, int length,
                                        int terminal);
    return 32'(kind) | (32'(rate) << 2) | (32'(modulation) << 4) | (32'(length - 1) << 6) |
        (32'(terminal) << 14);
  endfunction

  bmcd_plan_rules rules = new(
      BUILD_A != 0,
      BMCD_CHAIN_DELAY_4096,
      BMCD_CHAIN_DELAY_2048,
      BMCD_CHAIN_DELAY_1024,
      BMCD_MONITOR_TAIL
  );

  function automatic int period(int rate);
    return 2 << rate;
  endfunction

  function automatic int chain_delay(int rate);
    return rules.delay[rate];
  endfunction

  function automatic int length_ticks(logic [31:0] e);
    return (int'(e[13:6]) + 1) * period(int'(e[3:2]));
  endfunction

  // Behavioural time base
  // index_reg is the sample index of the last cycle, current_index that of this one.
  bit             model_locked = 0;
  int             index_reg = -1;
  int             current_index;
  int             model_n = 16;
  int             model_l = 64;
  int             model_number = -1;
  bmcd_plan_image model_active = null;
  bmcd_plan_image model_taken = null;
  bmcd_plan_image candidate = null;
  bit             take_due = 0;
  bit             strobe_enable = 1;
  bit             skip_strobe = 0;
  longint         first_strobe_cycle = -1;
  longint         relock_due = -1;
  bit             start_last = 0;
  int             swaps = 0;
  int             rejects = 0;
  int             done_events = 0;
  int             rejected_events = 0;
  int             ticks_seen = 0;
  longint         last_tick_cycle = -100;
  bmcd_plan_frame frames                    [$];

  // Strobe events of the model, by the cycle of their cause
  // A re-lock before any expected strobe since the last re-lock may be
  // counted either way, so it goes to relock_event_due.
  bit             model_missed = 0;
  bit             relock_since_expected = 0;
  longint         missing_due = -1;
  longint         early_due = -1;
  longint         late_due = -1;
  longint         relock_event_due = -1;
  int             strobe_events = 0;

  function automatic int frame_cycles(int n, int l);
    return 320 * n * l;
  endfunction

  function automatic int cutoff_index(int n, int l);
    return (n - 1) * l * 320 + BMCD_ISSUE_OFFSET * 320;
  endfunction

  always_comb begin
    if (frame_strobe) current_index = 0;
    else if (!model_locked) current_index = -1;
    else if (index_reg + 1 == frame_cycles(model_n, model_l)) current_index = 0;
    else current_index = index_reg + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_locked <= 0;
      index_reg <= -1;
      auto_strobe <= 1'b0;
      start_last <= 0;
      model_missed = 0;
      relock_since_expected = 0;
      missing_due = -1;
      early_due = -1;
      late_due = -1;
      relock_event_due = -1;
      relock_due = -1;
    end else begin
      bmcd_plan_frame frame;
      bit relock;
      logic tick_expected;

      // Strobe at every expected cycle unless skipped
      auto_strobe <= 1'b0;
      if (model_locked && strobe_enable && current_index + 1 == frame_cycles(
              model_n, model_l
          )) begin
        if (skip_strobe) skip_strobe = 0;
        else auto_strobe <= 1'b1;
      end

      // Ticks against the time base
      // A tick closer than 40 cycles to the last one is not taken
      tick_expected = current_index >= 0 && (current_index % 40) == 31 &&
          cycle - last_tick_cycle >= 40;
      if (tick_last) last_tick_cycle = cycle;
      if (tick_last !== tick_expected)
        error($sformatf("tick_last %b at index %0d", tick_last, current_index));
      if (tick_last && tick_expected) begin
        ticks_seen++;
        if (tick_tag !== {8'(model_number), 18'((current_index - 31) / 40)})
          error($sformatf("tag %h at index %0d of frame %0d", tick_tag, current_index, model_number
                ));
      end

      // Strobe events one or two cycles after their cause
      if (event_missing || event_early || event_late) strobe_events++;
      if (event_missing) begin
        if (missing_due >= 0 && cycle - missing_due <= 2) missing_due = -1;
        else error("STROBE_MISSING event without a missing strobe");
      end
      if (event_early) begin
        if (early_due >= 0 && cycle - early_due <= 2) early_due = -1;
        else if (relock_event_due >= 0 && cycle - relock_event_due <= 2) relock_event_due = -1;
        else error("STROBE_EARLY event without an early re-lock");
      end
      if (event_late) begin
        if (late_due >= 0 && cycle - late_due <= 2) late_due = -1;
        else if (relock_event_due >= 0 && cycle - relock_event_due <= 2) relock_event_due = -1;
        else error("STROBE_LATE event without a late re-lock");
      end
      if (missing_due >= 0 && cycle - missing_due > 2) begin
        error("missing strobe without its STROBE_MISSING event");
        missing_due = -1;
      end
      if (early_due >= 0 && cycle - early_due > 2) begin
        error("early re-lock without its STROBE_EARLY event");
        early_due = -1;
      end
      if (late_due >= 0 && cycle - late_due > 2) begin
        error("late re-lock without its STROBE_LATE event");
        late_due = -1;
      end
      if (relock_event_due >= 0 && cycle - relock_event_due > 2) begin
        error("second re-lock without its strobe event");
        relock_event_due = -1;
      end

      // Frame start in this cycle
      if (current_index == 0) begin
        relock = model_locked && frame_strobe && index_reg + 1 != frame_cycles(model_n, model_l);
        if (!model_locked) begin
          first_strobe_cycle = cycle;
          if (status_passed) begin
            model_n = int'(cfg_n_ts);
            model_l = int'(cfg_l_ts);
          end
        end
        if (take_due) begin
          model_active = candidate;
          model_n = candidate.n_ts;
          model_l = candidate.l_ts;
          take_due = 0;
          swaps++;
        end
        model_number = model_locked ? model_number + 1 : 0;
        frame = new(model_number, cycle, model_active, model_n, model_l);

        // Classify the strobe, the first one after reset is neither
        if (model_locked && !frame_strobe) begin
          missing_due = cycle;
          model_missed = 1;
          relock_since_expected = 0;
        end else if (relock && relock_since_expected) begin
          relock_event_due = cycle;
        end else if (relock) begin
          if (model_missed) late_due = cycle;
          else early_due = cycle;
          relock_since_expected = 1;
        end else if (model_locked) begin
          model_missed = 0;
          relock_since_expected = 0;
        end
        if (relock) begin
          frames[$].cut_pulse = cycle + 2;
          frame.relock_pulse = cycle + 2;
          relock_due = cycle + 2;
        end
        frames.push_back(frame);
      end

      // Commit decision one cycle after the cutoff cycle
      if (model_locked && index_reg == cutoff_index(model_n, model_l) && status_passed) begin
        take_due = 1;
        model_taken = candidate;
      end

      // Outputs named by the time base
      if (frame_start !== start_last)
        error($sformatf("frame_start %b expected %b", frame_start, start_last));
      if (start_last && frame_number !== 8'(model_number))
        error($sformatf("frame_number %0d expected %0d", frame_number, model_number));
      if (frame_relock !== (cycle == relock_due)) error($sformatf("frame_relock %b", frame_relock));
      if (event_commit_done) done_events++;
      if (event_commit_rejected) rejected_events++;
      if (commit_request && !(status_pending && status_locked))
        error("commit not shown as pending and locked in its request cycle");

      start_last <= current_index == 0;
      model_locked <= model_locked | frame_strobe;
      index_reg <= current_index;
    end
  end

  assign frame_strobe = auto_strobe | manual_strobe;

  // Descriptor log per frame, time slot and slot
  int            desc_count          [int];
  logic   [67:0] desc_last           [int];
  longint        desc_cycle          [int];
  int            desc_total = 0;
  int            desc_erased = 0;
  int            desc_erase_only = 0;
  int            desc_plan_error = 0;
  logic          rst_last = 1'b1;
  localparam int RUN_SPACING = 8;
  longint run_last = -1;
  longint run_first = -1;
  longint run_spacing_min = -1;

  function automatic int key(int frame, int ts, int slot);
    return ((frame & 255) << 11) | (ts << 6) | slot;
  endfunction

  always @(posedge clk) begin
    if (desc_valid) begin
      automatic
      int
      k = key(
          desc[BMCD_DESC_FRAME_LSB+:8], desc[BMCD_DESC_TS_LSB+:5], desc[BMCD_DESC_SLOT_LSB+:6]
      );
      desc_total++;
      if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK]) begin
        desc_erased++;
        if (run_last >= 0 && cycle - run_last < RUN_SPACING)
          error($sformatf("erasure descriptors %0d cycles apart", cycle - run_last));
        if (run_last >= 0 && (run_spacing_min < 0 || cycle - run_last < run_spacing_min))
          run_spacing_min = cycle - run_last;
        if (run_last < 0 || cycle - run_last > 1000) run_first = cycle;
        run_last = cycle;
      end
      if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE]) desc_erase_only++;
      if (rst_n && desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR]) desc_plan_error++;
      if (!rst_last) error("descriptor during reset or in the first cycle after it");
      desc_count[k] = desc_count.exists(k) ? desc_count[k] + 1 : 1;
      desc_last[k]  = desc;
      desc_cycle[k] = cycle;
    end
    rst_last <= rst_n;
  end

  // Every finished frame against its plan
  task automatic check_frames();
    bit expected_key[int];
    int ts_mode[int];
    int joined;
    int planned;
    int checked;
    planned = 0;
    checked = 0;
    joined  = 0;
    for (int i = 0; i + 1 < frames.size(); i++) begin
      bmcd_plan_frame frame;
      frame = frames[i];
      checked++;
      for (int ts = 0; ts < 32; ts++)
      for (int slot = 0; slot < 64; slot++) begin
        int k;
        logic [31:0] e;
        bit bad;
        longint erase_from;
        logic [3:0] base;
        logic [3:0] flags;
        logic [67:0] d;
        k = key(frame.number, ts, slot);
        expected_key[k] = 1;
        e = frame.plan == null ? 32'h0 : frame.plan.entry[ts*64+slot];
        bad = frame.plan != null && frame.plan.bad[ts*64+slot];
        if (ts >= frame.n_ts || (e[1:0] == 0 && !bad)) begin
          if (desc_count.exists(k))
            error(
                $sformatf(
                "frame %0d ts %0d slot %0d descriptor for no planned entry", frame.number, ts, slot
                ));
          continue;
        end
        planned++;
        if (!desc_count.exists(k) || desc_count[k] != 1) begin
          error($sformatf(
                "frame %0d ts %0d slot %0d descriptors %0d, expected 1",
                frame.number,
                ts,
                slot,
                desc_count.exists(
                    k
                ) ? desc_count[k] : 0
                ));
          continue;
        end
        d = desc_last[k];
        if (d[BMCD_DESC_FRAME_LSB-1:0] != {11'(ts * 64 + slot), e[25:14], 9'(e[13:6] + 1), e[5:0]}
            || d[BMCD_DESC_START_LSB+:18] != 18'(8 * frame.l_ts * ts))
          error($sformatf(
                "frame %0d ts %0d slot %0d descriptor %h, entry %h", frame.number, ts, slot, d, e));
        erase_from = NEVER;
        if (frame.cut_pulse >= 0) erase_from = frame.cut_pulse;
        if (ts == 0 && frame.relock_pulse >= 0 && frame.relock_pulse < erase_from)
          erase_from = frame.relock_pulse;
        base  = bad ? 4'b1001 : 4'b0000;
        flags = d[BMCD_DESC_FLAGS_LSB+:4];
        if (ts >= 1 && frame.relock_pulse >= 0) begin
          // A time slot whose issue point falls inside the run is erased as a whole
          int mode_key;
          mode_key = frame.number * 32 + ts;
          if (flags != base && flags != (base | 4'b1010))
            error($sformatf("frame %0d ts %0d slot %0d flags %b", frame.number, ts, slot, flags));
          else if (ts_mode.exists(mode_key) && ts_mode[mode_key] != int'(flags[1]))
            error($sformatf("frame %0d ts %0d partly erased", frame.number, ts));
          else if (ts > 1 && flags[1] && ts_mode.exists(mode_key - 1) && ts_mode[mode_key-1] == 0)
            error($sformatf(
                  "frame %0d ts %0d erased after a time slot issued normally", frame.number, ts));
          ts_mode[mode_key] = int'(flags[1]);
        end else if (flags != ((desc_cycle[k] >= erase_from) ? (base | 4'b1010) : base)) begin
          error($sformatf(
                "frame %0d ts %0d slot %0d flags %b at cycle %0d, erasures from %0d",
                frame.number,
                ts,
                slot,
                flags,
                desc_cycle[k],
                erase_from
                ));
        end
      end
    end
    foreach (desc_count[k]) begin
      bit in_checked;
      in_checked = 0;
      for (int i = 0; i + 1 < frames.size(); i++)
      if ((frames[i].number & 255) == (k >> 11)) in_checked = 1;
      if (in_checked && !expected_key.exists(k))
        error($sformatf("descriptor for frame %0d ts %0d slot %0d", k >> 11, (k >> 6) & 31, k & 63
              ));
    end
    $display("INFO: %0d frames checked, %0d planned bursts, %0d descriptors, %0d erasures",
             checked, planned, desc_total, desc_erased);
    $display("MEASURE planned_bursts %0d", planned);
    foreach (ts_mode[k]) if (ts_mode[k] == 1 && k % 32 > 1) joined++;
    $display("MEASURE erasure_spacing_min %0d cycles, later time slots erased after a re-lock %0d",
             run_spacing_min, joined);
  endtask

  // Waiting on the time base, from a negative edge
  task automatic wait_index(int index);
    do @(negedge clk); while (current_index != index);
  endtask

  task automatic wait_frames(int count);
    repeat (count) wait_index(0);
  endtask

  // Strobe in the cycle with this index of the running frame
  task automatic strobe_at(int index);
    wait_index(index - 1);
    @(posedge clk);
    manual_strobe <= 1'b1;
    @(posedge clk);
    manual_strobe <= 1'b0;
  endtask

  // Commit request in the cycle with this index, or in the next cycle for -1
  task automatic request_commit(bmcd_plan_image p, int index);
    for (int i = 0; i < 2048; i++) begin
      bank[shadow_bank][i] = p.entry[i];
      bank_bad[shadow_bank][i] = p.bad[i];
    end
    cfg_n_ts  = 6'(p.n_ts);
    cfg_l_ts  = 10'(p.l_ts);
    candidate = p.copy();
    if (index >= 0) wait_index(index - 1);
    @(posedge clk);
    commit_request <= 1'b1;
    @(posedge clk);
    commit_request <= 1'b0;
  endtask

  // Verdict of the running check, with the first cycle PASSED reads 1
  task automatic await_verdict(output bit passed, output logic [4:0] cause, output int entry_at,
                               output longint passed_cycle);
    bit event_before;
    passed = 0;
    cause = 5'd0;
    entry_at = -1;
    passed_cycle = -1;
    event_before = 0;
    forever begin
      @(negedge clk);
      if (status_passed) begin
        passed = 1;
        passed_cycle = cycle;
        return;
      end

      // The csr registers the event at the edge that clears PENDING and LOCKED
      if (!status_pending) begin
        cause = status_reject_cause;
        entry_at = int'(status_reject_entry);
        if (!event_before || event_commit_rejected || status_locked || cause == 0)
          error($sformatf(
                "rejection shows event %b then %b, locked %b, cause %b",
                event_before,
                event_commit_rejected,
                status_locked,
                cause
                ));
        return;
      end
      event_before = event_commit_rejected;
    end
  endtask

  // Commit and compare the verdict with the model, then wait for the swap if it passes
  task automatic commit_expect(bmcd_plan_image p, string what, output bit passed);
    logic [4:0] expected;
    logic [4:0] cause;
    int first_entry;
    int entry_at;
    longint passed_cycle;
    expected = rules.model_check(p, model_taken, first_entry);
    request_commit(p, -1);
    await_verdict(passed, cause, entry_at, passed_cycle);
    if (passed != (expected == 0) || (!passed && cause != expected)) begin
      error($sformatf("%s: passed %0d cause %b, model gives %b", what, passed, cause, expected));
    end else if (!passed && entry_at != first_entry) begin
      error($sformatf("%s: entry at fault %0d, model gives %0d", what, entry_at, first_entry));
    end else begin
      if (passed) $display("INFO: %s passes", what);
      else $display("INFO: %s rejected, cause %b", what, cause);
    end
    if (!passed) rejects++;
    if (passed && model_locked) wait_swap();
  endtask

  task automatic wait_swap();
    int start;
    start = swaps;
    while (swaps == start) @(negedge clk);

    // Let the shadow bank follow the swap before it is written
    repeat (4) @(negedge clk);
  endtask

  // First plan, committed before the first strobe so that it is active from frame 1
  task automatic start_with(bmcd_plan_image p);
    bit passed;
    commit_expect(p, "first plan", passed);
    if (!passed) $fatal(1, "first plan rejected");
    @(posedge clk);
    manual_strobe <= 1'b1;
    @(posedge clk);
    manual_strobe <= 1'b0;
    wait_swap();
    $display("INFO: frame %0d starts under the first plan", model_number);
  endtask

  // Plan with every slot planned, monitor bursts in a few slots
  function automatic bmcd_plan_image full_plan(int n, int l, int rate);
    bmcd_plan_image p;
    p = new(n, l);
    for (int t = 0; t < n; t++)
    for (int s = 0; s < 64; s++) begin
      int kind;
      int capacity;
      kind = (s % 16 == 3) ? BMCD_TYPE_SYNC : BMCD_TYPE_DATA;
      capacity = (l << (2 - rate)) - 16;
      p.set(t, s, entry(
            kind,
            rate,
            $urandom_range(
                1
            ),
            $urandom_range(
                1, capacity > 256 ? 256 : capacity
            ),
            $urandom_range(
                4095)
            ));
    end
    return p;
  endfunction

  // Random plan with at most three monitor bursts per time slot
  function automatic bmcd_plan_image random_plan(int n, int l, int rate);
    bmcd_plan_image p;
    p = new(n, l);
    for (int t = 0; t < n; t++) begin
      int monitors;
      monitors = 0;
      for (int s = 0; s < 64; s++) begin
        int kind;
        int length;
        kind   = $urandom_range(3);
        length = $urandom_range(1, (l << (2 - rate)) - 8 > 256 ? 256 : (l << (2 - rate)) - 8);
        if ($urandom_range(3) == 0) kind = 0;
        if (kind >= 2) begin
          if (monitors >= 3 || (t % 2) == 1) kind = 1;
          else monitors++;
        end
        if (kind != 0)
          p.set(t, s, entry(kind, rate, $urandom_range(1), length, $urandom_range(4095)));
      end
    end
    return p;
  endfunction

  // Plans swap, rejections, an early strobe and the rate guard at its boundary
  task automatic test_smoke();
    bmcd_plan_image plan_a;
    bmcd_plan_image plan_b;
    bmcd_plan_image plan_c;
    logic [4:0] cause;
    int entry_at;
    longint passed_cycle;
    bit passed;
    plan_a = random_plan(3, 19, 0);
    start_with(plan_a);
    wait_frames(3);

    // Commit after the cutoff, taken one frame later
    plan_b = random_plan(3, 19, 0);
    plan_b.set(2, 63, entry(2, 0, 0, 20, 63));
    request_commit(plan_b, cutoff_index(3, 19) + 80);
    await_verdict(passed, cause, entry_at, passed_cycle);
    if (!passed) error("plan B rejected");
    wait_swap();
    wait_frames(2);

    plan_c = plan_b.copy();
    for (int slot = 0; slot < 9; slot++) plan_c.set(1, slot, entry(2, 0, 0, 16, slot));
    commit_expect(plan_c, "overload", passed);
    plan_c = plan_b.copy();
    plan_c.set(2, 5, entry(1, 3, 0, 10, 1));
    commit_expect(plan_c, "malformed entry", passed);
    plan_c = plan_b.copy();
    plan_c.set(0, 7, entry(1, 0, 0, 76, 3));
    plan_c.set(1, 7, entry(1, 2, 0, 5, 3));
    commit_expect(plan_c, "rate change without guard", passed);
    plan_c = new(3, 19);
    for (int slot = 0; slot < 8; slot++) plan_c.set(0, slot, entry(2, 0, 0, 16, slot));
    commit_expect(plan_c, "cross-edge overload", passed);

    // Early strobe in time slot 1
    wait_frames(1);
    strobe_at(19 * 320 + 5000);
    wait_frames(2);

    // Rate guard at its boundary, 4.096 then 1.024 Msymbol/s
    for (int length = 51; length >= 50; length--) begin
      plan_c = new(4, 19);
      plan_c.set(0, 9, entry(1, 0, 0, length, 9));
      plan_c.set(2, 9, entry(1, 2, 0, 5, 9));
      commit_expect(plan_c, $sformatf("rate guard, length %0d", length), passed);
    end
    wait_frames(2);
  endtask

  // Plans that break a rule only against themselves across the frame edge
  task automatic test_self_edge_guard();
    bmcd_plan_image base;
    bmcd_plan_image p;
    bit passed;
    base = new(4, 40);
    for (int s = 0; s < 64; s++) base.set(1, s, entry(1, 2, 0, 20, s));
    start_with(base);
    for (int length = 60; length >= 57; length--) begin
      p = base.copy();
      p.set(0, 5, entry(1, 2, 0, 5, 5));
      p.set(1, 5, 32'h0);
      p.set(3, 5, entry(1, 0, 1, length, 5));
      commit_expect(p, $sformatf(
                    "4.096 burst of %0d symbols at the frame end, 1.024 in time slot 0", length),
                    passed);
    end
    p = base.copy();
    p.set(0, 6, entry(1, 0, 0, 30, 6));
    p.set(1, 6, 32'h0);
    p.set(3, 6, entry(3, 2, 0, 40, 6));
    commit_expect(p, "acquisition at 1.024 ending the frame, 4.096 in time slot 0", passed);
    wait_frames(2);
  endtask

  task automatic test_self_edge_monitor();
    bmcd_plan_image base;
    bmcd_plan_image p;
    bit passed;
    base = new(4, 24);
    for (int s = 0; s < 64; s++) base.set(1, s, entry(1, 0, 0, 20, s));
    start_with(base);
    for (int sync_count = 5; sync_count >= 4; sync_count--) begin
      p = base.copy();
      for (int s = 0; s < sync_count; s++) p.set(0, 40 + s, entry(2, 0, 0, 16, s));
      for (int s = 0; s < 4; s++) p.set(3, 50 + s, entry(3, 0, 0, 90, s));
      commit_expect(p, $sformatf(
                    "%0d synchronization in time slot 0, 4 spilling acquisition", sync_count),
                    passed);
    end
    wait_frames(2);
  endtask

  // Synchronization bursts of one length at rate code 0, one per slot from slot 0
  function automatic bmcd_plan_image sync_plan(int n, int l, int length, int ts_0, int ts_1 = 0,
                                               int ts_2 = 0);
    bmcd_plan_image p;
    int per_ts[3];
    int slot;
    p = new(n, l);
    per_ts = '{ts_0, ts_1, ts_2};
    slot = 0;
    foreach (per_ts[t])
    for (int k = 0; k < per_ts[t]; k++) begin
      p.set(t, slot, entry(2, 0, 0, length, 300 + slot));
      slot++;
    end
    return p;
  endfunction

  // Eight and nine monitor windows at N_TS of 1, 2 and 3, each after a plan without monitors
  task automatic test_monitor_count();
    bmcd_plan_image base;
    bmcd_plan_image p;
    base = new(3, 40);
    for (int s = 16; s < 64; s++) base.set(0, s, entry(1, 0, 0, 20, s));
    start_with(base);

    // Short bursts in a frame of one time slot
    p = sync_plan(1, 40, 16, 9);
    commit_verdict(p, "N_TS 1, nine short synchronization bursts", 0);
    p = sync_plan(1, 40, 16, 8);
    commit_verdict(p, "N_TS 1, eight short synchronization bursts", 1);
    commit_verdict(base, "plan without monitors after N_TS 1", 1);

    // Windows of 150 symbols outlast the frame of 320 ticks without spilling
    p = sync_plan(1, 40, 150, 5);
    commit_verdict(p, "N_TS 1, five synchronization windows longer than the frame", 0);
    p = sync_plan(1, 40, 150, 4);
    commit_verdict(p, "N_TS 1, four synchronization windows longer than the frame", 1);
    commit_verdict(base, "plan without monitors after long windows", 1);

    // Windows of 158 symbols spill, so each touches both time slots from either end
    p = sync_plan(2, 40, 158, 4, 5);
    commit_verdict(p, "N_TS 2, nine spilling synchronization bursts", 0);
    p = sync_plan(2, 40, 158, 4, 4);
    commit_verdict(p, "N_TS 2, eight spilling synchronization bursts", 1);
    wait_frames(2);
    commit_verdict(base, "plan without monitors after N_TS 2", 1);

    // Spilling windows in time slots 1 and 2 touch all three time slots
    p = sync_plan(3, 40, 158, 0, 5, 4);
    commit_verdict(p, "N_TS 3, nine spilling synchronization bursts", 0);
    p = sync_plan(3, 40, 158, 0, 4, 4);
    commit_verdict(p, "N_TS 3, eight spilling synchronization bursts", 1);
    wait_frames(2);
    commit_verdict(base, "plan without monitors after N_TS 3", 1);
    wait_frames(2);
  endtask

  // Re-locks at points across the frame, every planned burst keeps one descriptor
  task automatic relock_points(bit late);
    bmcd_plan_image p;
    int points[$];
    int frame_length;
    p = full_plan(3, 19, 0);
    frame_length = frame_cycles(3, 19);
    points = '{
        100,
        320 + 20,
        19 * 320 + 450,
        cutoff_index(3, 19) - 1,
        cutoff_index(3, 19),
        cutoff_index(3, 19) + 1,
        cutoff_index(3, 19) + 40,
        frame_length - 1500
    };
    start_with(p);
    foreach (points[i]) begin
      wait_frames(1);
      if (late) skip_strobe = 1;
      if (late) wait_frames(1);
      if (late) $display("INFO: late strobe at index %0d of frame %0d", points[i], model_number);
      else $display("INFO: early strobe at index %0d of frame %0d", points[i], model_number);
      strobe_at(points[i]);
    end

    // Second re-lock while the first one's erasure run is active
    wait_frames(1);
    if (late) skip_strobe = 1;
    if (late) wait_frames(1);
    strobe_at(340);
    strobe_at(200);

    // Missing strobe, one on time, then an early one after the cutoff
    wait_frames(1);
    skip_strobe = 1;
    wait_frames(2);
    strobe_at(frame_length - 1750);
    wait_frames(3);
  endtask

  // Longest frame, every entry planned, cut early by a strobe
  task automatic test_relock_long();
    bmcd_plan_image p;
    p = full_plan(32, 19, 0);
    start_with(p);
    wait_frames(1);
    $display("INFO: early strobe at index 100 of frame %0d, 2,048 entries to erase", model_number);
    strobe_at(100);
    wait_frames(1);
    $display("MEASURE run_cycles %0d from the first to the last erasure descriptor",
             run_last - run_first);
    if (run_last - run_first < 2047 * RUN_SPACING)
      error($sformatf("run of %0d cycles is too short for 2,048 erasures", run_last - run_first));
  endtask

  // Issue trace around a re-lock, by cycle
  bit          trace_on = 0;
  logic [10:0] read_log     [longint];
  logic [67:0] desc_log     [longint];
  bit          erasure_log  [longint];
  bit          erasing_log  [longint];

  always @(negedge clk) begin
    if (trace_on) begin
      if (issue_req) read_log[cycle] = issue_address;
      if (desc_valid) desc_log[cycle] = desc;
      erasure_log[cycle] = event_erasure;
      erasing_log[cycle] = status_erasing;
    end
  end

  // Expected read of each entry
  typedef struct {
    int ts;
    int slot;
    longint read;
    bit erased;
  } expected_read_t;

  expected_read_t expected_reads         [$];
  longint         expected_run_end;
  longint         expected_effect;
  longint         expected_last_run_read;

  function automatic bit planned(bmcd_plan_image p, int ts, int slot);
    return p.entry[ts*64+slot][1:0] != 2'd0;
  endfunction

  // Read cycles from the first entry of a run to the end of the time slot that the new frame's
  // first issue point names. That issue point joins the run when it takes effect no later than
  // the answer to the run's last read, and otherwise reads from p + 2.
  function automatic void relock_schedule(bmcd_plan_image p, int first_ts, int first_slot,
                                          longint first_read, longint strobe);
    longint read;
    longint last;
    expected_read_t entry_read;
    expected_reads.delete();
    read = first_read;
    last = first_read;

    // Rest of the cut frame, then time slot 0 of the new frame
    for (int t = first_ts; t <= p.n_ts; t++)
    for (int s = (t == first_ts) ? first_slot : 0; s < 64; s++) begin
      entry_read = '{t % p.n_ts, s, read, 1'b1};
      expected_reads.push_back(entry_read);
      last = read;
      read += planned(p, t % p.n_ts, s) ? RUN_SPACING : 1;
    end
    expected_last_run_read = last;

    // Time slot 1 of the new frame
    expected_effect = strobe + 320 * BMCD_ISSUE_OFFSET + 1;
    if (expected_effect <= last + 3) begin
      if (read < expected_effect) read = expected_effect;
      for (int s = 0; s < 64; s++) begin
        entry_read = '{1, s, read, 1'b1};
        expected_reads.push_back(entry_read);
        last = read;
        read += planned(p, 1, s) ? RUN_SPACING : 1;
      end
    end else begin
      for (int s = 0; s < 64; s++) begin
        entry_read = '{1, s, expected_effect + 1 + s, 1'b0};
        expected_reads.push_back(entry_read);
      end
    end
    expected_run_end = last + 3;
  endfunction

  // Trace against the schedule: reads, descriptors, erasure events and ERASING
  function automatic void check_schedule(bmcd_plan_image p, longint from_cycle, longint end_cycle);
    int wrong_reads;
    int wrong_desc;
    int erasures;
    int expected_erasures;
    bit expected_desc[longint];
    wrong_reads = 0;
    wrong_desc = 0;
    erasures = 0;
    expected_erasures = 0;
    foreach (expected_reads[i]) begin
      expected_read_t e;
      longint present;
      logic [67:0] d;
      e = expected_reads[i];
      if (!read_log.exists(e.read) || read_log[e.read] != 11'(e.ts * 64 + e.slot)) begin
        wrong_reads++;
        error($sformatf(
              "ts %0d slot %0d not read in cycle %0d (%s)",
              e.ts,
              e.slot,
              e.read,
              read_log.exists(
                  e.read
              ) ? $sformatf(
                  "read %h", read_log[e.read]
              ) : "no read"
              ));
      end
      if (!planned(p, e.ts, e.slot)) continue;
      present = e.read + 4;
      expected_desc[present] = 1;
      if (e.erased) expected_erasures++;
      if (!desc_log.exists(present)) begin
        wrong_desc++;
        error($sformatf("ts %0d slot %0d no descriptor in cycle %0d", e.ts, e.slot, present));
        continue;
      end
      d = desc_log[present];
      if (d[BMCD_DESC_TS_LSB+:5] != 5'(e.ts) || d[BMCD_DESC_SLOT_LSB+:6] != 6'(e.slot) ||
          d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] != e.erased ||
          erasure_log[present] != e.erased) begin
        wrong_desc++;
        error($sformatf(
              "ts %0d slot %0d descriptor %h erasure event %b in cycle %0d",
              e.ts,
              e.slot,
              d,
              erasure_log[present],
              present
              ));
      end
    end

    // Nothing else leaves, and each erasure event has its descriptor
    foreach (desc_log[c])
    if (c >= from_cycle && c < end_cycle && !expected_desc.exists(c)) begin
      wrong_desc++;
      error($sformatf("descriptor %h in cycle %0d, none expected", desc_log[c], c));
    end
    foreach (erasure_log[c]) if (c >= from_cycle && c < end_cycle && erasure_log[c]) erasures++;
    if (erasures != expected_erasures)
      error($sformatf("%0d erasure events, expected %0d", erasures, expected_erasures));

    // ERASING holds until the last read of the run is answered
    for (longint c = from_cycle; c < expected_run_end + 16; c++)
    if (erasing_log[c] != (c <= expected_run_end)) begin
      error(
          $sformatf(
          "ERASING %b in cycle %0d, the run ends in cycle %0d", erasing_log[c], c, expected_run_end
          ));
      break;
    end
    for (longint c = from_cycle; c < end_cycle; c++)
    if (!erasing_log[c]) begin
      $display("MEASURE erasing_fall cycle %0d expected %0d", c, expected_run_end + 1);
      break;
    end
    $display("MEASURE schedule_reads %0d wrong_reads %0d wrong_descriptors %0d erasures %0d",
             expected_reads.size(), wrong_reads, wrong_desc, erasures);
  endfunction

  // Run the trace over a strobe at a later index of the running frame, from a negative edge
  task automatic traced_strobe(bmcd_plan_image p, int index, int first_ts, int first_slot,
                               longint first_read_offset);
    longint strobe;
    strobe = cycle - current_index + index;
    relock_schedule(p, first_ts, first_slot, strobe + first_read_offset, strobe);
    $display("INFO: strobe at index %0d of frame %0d, run of %0d entries", index, model_number,
             expected_reads.size() - 64);
    $display("INFO: last run read in cycle %0d, issue point effective in cycle %0d (%0d later)",
             expected_last_run_read, expected_effect, expected_effect - expected_last_run_read);
    read_log.delete();
    desc_log.delete();
    erasure_log.delete();
    erasing_log.delete();
    trace_on = 1;
    strobe_at(index);
    repeat (3000) @(negedge clk);
    trace_on = 0;
    check_schedule(p, strobe + 2, strobe + 3000);
  endtask

  // Issue point joining a run after the run's last read, of an empty entry
  // Time slot 3 and entries 0 to 62 of time slot 0 hold 27 planned entries,
  // so the last read comes 3 cycles before the issue point takes effect.
  task automatic test_relock_join();
    bmcd_plan_image p;
    p = new(4, 19);
    for (int s = 0; s < 14; s++) p.set(3, s, entry(1, 0, 0, 20, s));
    for (int s = 0; s < 13; s++) p.set(0, 3 * s, entry(1, 0, 0, 20, 3 * s));
    for (int s = 0; s < 64; s++) if (s % 3 != 1) p.set(1, s, entry(1, 0, 0, 20, 100 + s));
    for (int s = 0; s < 8; s++) p.set(2, 4 * s, entry(1, 0, 0, 20, 200 + s));
    start_with(p);
    wait_frames(1);

    // No issue runs at the strobe, so the run reads from frame_relock on
    traced_strobe(p, 19 * 320 + 1000, 3, 0, 2);
    if (expected_effect - expected_last_run_read != 3)
      error("the schedule does not join 3 cycles after the last read");
    wait_frames(2);
  endtask

  // Issue point 4 cycles after a run's last read, of a planned entry
  // The strobe interrupts the issue of time slot 2, whose entry presented in
  // the frame_relock cycle starts the run.
  task automatic test_relock_after_run();
    bmcd_plan_image p;
    int issue_read;
    int found;
    p = new(4, 19);
    for (int s = 0; s < 10; s++) p.set(3, 2 * s, entry(1, 0, 0, 20, 2 * s));
    for (int s = 0; s < 10; s++) p.set(0, 5 * s, entry(1, 0, 0, 20, 5 * s));
    p.set(0, 63, entry(1, 0, 0, 20, 63));
    for (int s = 0; s < 64; s++) if (s % 4 != 2) p.set(1, s, entry(1, 0, 0, 20, 100 + s));
    start_with(p);
    wait_frames(1);

    // Entry s of time slot 2 is read at p + 2 + s and presented at p + 6 + s
    issue_read = 19 * 320 + 320 + 2;
    found = -1;
    for (int index = issue_read + 2; index < issue_read + 66 && found < 0; index++) begin
      relock_schedule(p, 2, index + 2 - (issue_read + 4), cycle - current_index + index - 2,
                      cycle - current_index + index);
      if (expected_effect - expected_last_run_read == 4) found = index;
    end
    if (found < 0) $fatal(1, "no strobe puts the issue point 4 cycles after the run");
    traced_strobe(p, found, 2, found + 2 - (issue_read + 4), -2);
    wait_frames(2);
  endtask

  // Enable margins of the plan description, in ticks
  localparam int EARLY_FINAL = 70;
  int open_margin [3];
  int close_margin[4] [3];

  function automatic void set_margins();
    for (int r = 0; r < 3; r++) begin
      open_margin[r] = 8 * period(r) + chain_delay(r) - 24;
      close_margin[BMCD_TYPE_DATA][r] = chain_delay(r) + 16 * period(r);
      close_margin[BMCD_TYPE_ACQ][r] = chain_delay(r) + 8 * period(r);
      close_margin[BMCD_TYPE_SYNC][r] = chain_delay(r);
    end
  endfunction

  // Last block of a burst's enable interval
  function automatic longint close_block(logic [31:0] e, longint start);
    return (start + rules.air_ticks(e) - 1 + close_margin[e[1:0]][e[3:2]]) / 8;
  endfunction

  // Intervals of plan p, which runs from frame 1, that cover a block
  function automatic logic [63:0] enables_of(bmcd_plan_image p, int frames, longint block);
    logic [63:0] expected;
    int frame_ticks;
    frame_ticks = 8 * p.n_ts * p.l_ts;
    expected = 64'd0;
    for (int f = 1; f <= frames + 1; f++)
    for (int t = 0; t < p.n_ts; t++)
    for (int s = 0; s < 64; s++) begin
      logic [31:0] e;
      longint start;
      longint first_block;
      e = p.entry[t*64+s];
      if (e[1:0] == 0) continue;
      start = longint'(f) * frame_ticks + 8 * t * p.l_ts;
      first_block = (start - open_margin[e[3:2]]) / 8;
      if (block >= first_block && block <= close_block(e, start)) expected[s] = 1'b1;
    end
    return expected;
  endfunction

  // Compare every cycle's enables with the intervals of plan p
  // The early vector of a unit's own block is final once the issue of the
  // unit has written its last entry, 70 cycles into the unit.
  task automatic check_enables(bmcd_plan_image p, int frames);
    longint check_end;
    int mismatches;
    int early_mismatches;
    int early_checks;
    check_end = first_strobe_cycle + longint'(frames) * frame_cycles(p.n_ts, p.l_ts);
    $display("INFO: checking slot enables for %0d frames", frames);

    // Every cycle presents the enable of the block before the current unit
    mismatches = 0;
    early_mismatches = 0;
    early_checks = 0;
    while (cycle < check_end) begin
      longint absolute;
      longint unit;
      longint block;
      logic [63:0] expected;
      @(negedge clk);
      absolute = cycle - first_strobe_cycle;
      unit = absolute / 320;
      block = (absolute % 320 >= 2) ? unit - 1 : unit - 2;
      expected = enables_of(p, frames, block);
      if (plan_slot_enable !== expected) begin
        mismatches++;
        if (mismatches < 10)
          error($sformatf("block %0d enables %h, expected %h", block, plan_slot_enable, expected));
      end
      if (absolute % 320 >= EARLY_FINAL || absolute % 320 < 2) begin
        expected = enables_of(p, frames, block + 1);
        early_checks++;
        if (plan_slot_enable_early !== expected) begin
          early_mismatches++;
          if (early_mismatches < 10)
            error($sformatf(
                  "block %0d early enables %h, expected %h",
                  block + 1,
                  plan_slot_enable_early,
                  expected
                  ));
        end
      end
    end
    $display("MEASURE enable_mismatches %0d", mismatches);
    $display("MEASURE early_enable_mismatches %0d of %0d cycles", early_mismatches, early_checks);
  endtask

  // Slot enable intervals of acquisition, data and synchronization bursts
  task automatic test_acq_hold();
    bmcd_plan_image p;
    p = new(2, 40);
    p.set(0, 10, entry(3, 0, 0, 40, 10));
    p.set(0, 11, entry(3, 1, 0, 20, 11));
    p.set(0, 12, entry(3, 2, 0, 10, 12));
    p.set(0, 13, entry(1, 0, 0, 40, 13));
    p.set(0, 14, entry(2, 2, 0, 16, 14));
    p.set(1, 15, entry(3, 0, 1, 150, 15));
    p.set(1, 16, entry(3, 2, 0, 40, 16));
    p.set(1, 17, entry(1, 1, 0, 70, 17));
    set_margins();
    start_with(p);
    check_enables(p, 5);

    // An acquisition burst 7 symbols late keeps its slot until its last sample
    for (int s = 10; s <= 16; s++) begin
      logic [31:0] e;
      int r;
      e = p.entry[(s>=15?64 : 0)+s];
      if (e[1:0] != BMCD_TYPE_ACQ) continue;
      r = int'(e[3:2]);
      if (close_block(e, 0) < (length_ticks(e) - period(r) + 7 * period(r) + chain_delay(r)) / 8)
        error($sformatf("slot %0d enable ends before a burst 7 symbols late", s));
    end
  endtask

  // Shortest time slots, so that bursts open in the unit of their own issue
  task automatic test_early_enable();
    bmcd_plan_image p;
    p = new(3, 19);
    for (int t = 0; t < 3; t++) begin
      p.set(t, 0, entry(1, 2, 0, 10, 1));
      p.set(t, 63, entry(1, 2, 1, 19, 2));
      p.set(t, 5, entry(1, 0, 0, 40, 3));
    end
    p.set(1, 20, entry(1, 1, 0, 30, 4));
    p.set(2, 40, entry(2, 2, 0, 12, 5));
    set_margins();
    start_with(p);
    check_enables(p, 6);
  endtask

  // Build A data bursts hold their slot for preamble, unique word, data and the demodulator lag
  task automatic test_build_a_enable();
    bmcd_plan_image p;
    if (BUILD_A == 0) $fatal(1, "build_a_enable needs the build A bench");
    p = new(2, 100);
    for (int t = 0; t < 2; t++) begin
      p.set(t, 3, entry(1, 0, 0, 256, 3));
      p.set(t, 4, entry(1, 1, 0, 136, 4));
      p.set(t, 5, entry(1, 2, 1, 36, 5));
    end
    p.set(1, 6, entry(1, 2, 0, 8, 6));
    p.set(0, 7, entry(3, 1, 0, 40, 7));
    p.set(1, 8, entry(2, 0, 0, 128, 8));
    p.set(1, 40, entry(1, 0, 1, 100, 40));
    p.set(0, 61, entry(1, 2, 0, 20, 61));
    set_margins();
    start_with(p);
    check_enables(p, 4);

    // The last data symbol of a terminal 4 symbols late is interpolated from the pair 15
    // symbols after the planned last symbol, so that pair's second sample must be enabled.
    for (int t = 0; t < 2; t++)
      for (int s = 0; s < 64; s++) begin
        logic [31:0] e;
        int r;
        longint needed;
        e = p.entry[t*64+s];
        if (e[1:0] != BMCD_TYPE_DATA) continue;
        r = int'(e[3:2]);
        needed = (56 + int'(e[13:6]) + 15) * period(r) + period(r) / 2 + chain_delay(r);
        if (close_block(e, 0) < needed / 8)
          error($sformatf(
                "slot %0d enable ends at block %0d, demodulator needs block %0d",
                s,
                close_block(
                    e, 0
                ),
                needed / 8
                ));
      end
  endtask

  // Double-bit error in a shadow entry, recounted at every commit
  task automatic test_double_bit_recheck();
    bmcd_plan_image base;
    bmcd_plan_image p;
    bit passed;
    base = new(4, 24);
    for (int s = 0; s < 64; s++) base.set(2, s, entry(1, 0, 0, 20, s));
    start_with(base);

    p = base.copy();
    for (int s = 0; s < 8; s++) p.set(1, s, entry(2, 0, 0, 16, s));
    p.set(1, 20, entry(2, 0, 0, 16, 20));
    p.bad[1*64+20] = 1;
    commit_expect(p, "uncorrectable entry", passed);
    commit_expect(p, "uncorrectable entry left in place", passed);

    p.bad[1*64+20] = 0;
    commit_expect(p, "entry rewritten as a ninth synchronization burst", passed);
    p.set(1, 20, entry(1, 0, 0, 16, 20));
    commit_expect(p, "entry rewritten as data", passed);
    wait_frames(2);

    p = p.copy();
    p.set(3, 30, entry(1, 0, 0, 16, 30));
    p.bad[3*64+30] = 1;
    p.n_ts = 3;
    commit_expect(p, "uncorrectable entry beyond N_TS", passed);
    wait_frames(1);
    p = p.copy();
    p.n_ts = 4;
    commit_expect(p, "same entry inside N_TS", passed);
    p.l_ts = 19;
    p.bad[3*64+30] = 0;
    p.set(2, 40, entry(1, 0, 0, 77, 40));
    commit_expect(p, "burst too long for a shorter time slot", passed);
    wait_frames(2);
  endtask

  // Uncorrectable entries that appear in the active bank, as an upset makes them
  task automatic test_active_upset();
    localparam int PLANNED = 5;
    localparam int EMPTY = 6;
    bmcd_plan_image base;
    bmcd_plan_image broken;
    bit passed;
    base = random_plan(3, 19, 0);
    base.set(0, PLANNED, entry(1, 0, 0, 20, PLANNED));
    base.set(0, EMPTY, 32'h0);
    start_with(base);
    wait_frames(1);

    // Break one planned and one empty entry of time slot 0 after the frame start, so that the
    // frame already running keeps clean descriptors and the next frame is the first to erase
    repeat (10) @(negedge clk);
    broken = model_active.copy();
    broken.bad[PLANNED] = 1'b1;
    broken.bad[EMPTY] = 1'b1;
    model_active = broken;
    bank_bad[issue_bank][PLANNED] = 1'b1;
    bank_bad[issue_bank][EMPTY] = 1'b1;
    $display("INFO: entries %0d and %0d of bank %0d broken in frame %0d", PLANNED, EMPTY,
             issue_bank, model_number);
    wait_frames(3);

    // A clean plan committed over it ends the erasures
    commit_expect(base, "clean plan after the upset", passed);
    if (!passed) error("clean plan after the upset rejected");
    wait_frames(2);
    $display("MEASURE plan_error_descriptors %0d", desc_plan_error);
    if (desc_plan_error != 6) error("the broken entries were not issued in exactly three frames");
  endtask

  // Commit that must give the expected verdict, besides agreeing with the model
  task automatic commit_verdict(bmcd_plan_image p, string what, bit expected);
    bit passed;
    string outcome;
    commit_expect(p, what, passed);
    outcome = passed ? "passed" : "was rejected";
    if (passed != expected) error($sformatf("%s %s against the rules", what, outcome));
  endtask

  // Build A room in the time slot, gap between bursts of one slot and the rate guard
  task automatic test_build_a_gap();
    bmcd_plan_image base;
    bmcd_plan_image p;
    int fit_limits[3];
    int gap_limits[2];
    if (BUILD_A == 0) $fatal(1, "build_a_gap needs the build A bench");

    // Time slots of 256, 128 and 64 symbols at rate codes 0, 1 and 2
    base = new(4, 64);
    for (int s = 0; s < 16; s++) base.set(2, s, entry(1, 0, 0, 20, s));
    start_with(base);

    // Room for 60 symbols besides the data
    fit_limits = '{196, 68, 4};
    for (int r = 0; r < 3; r++)
      for (int length = fit_limits[r] + 1; length >= fit_limits[r]; length--) begin
        p = base.copy();
        p.set(0, 20 + r, entry(1, r, 1, length, r));
        commit_verdict(p, $sformatf("rate %0d, %0d data symbols alone in a time slot", r, length),
                       length == fit_limits[r]);
      end

    // Gap of 8 symbols after preamble, unique word and data
    gap_limits = '{192, 64};
    for (int r = 0; r < 2; r++)
      for (int length = gap_limits[r] + 1; length >= gap_limits[r]; length--) begin
        p = base.copy();
        p.set(0, 20 + r, entry(1, r, 0, length, r));
        p.set(1, 20 + r, entry(1, r, 0, 4, r));
        commit_verdict(p, $sformatf(
                       "rate %0d, %0d data symbols then a burst at the next time slot", r, length),
                       length == gap_limits[r]);
      end
    for (int length = 65; length >= 64; length--) begin
      p = base.copy();
      p.set(3, 30, entry(1, 1, 0, length, 30));
      p.set(0, 30, entry(1, 1, 0, 8, 30));
      commit_verdict(p, $sformatf("%0d data symbols ending the frame, burst in time slot 0", length
                     ), length == 64);
    end

    // Synchronization bursts carry no preamble
    for (int length = 249; length >= 248; length--) begin
      p = base.copy();
      p.set(3, 31, entry(2, 0, 0, length, 31));
      p.set(0, 31, entry(2, 0, 0, 8, 31));
      commit_verdict(p, $sformatf(
                     "%0d synchronization symbols ending the frame, one in time slot 0", length),
                     length == 248);
    end

    // The preamble and unique word count towards the rate guard
    foreach (gap_limits[i]) begin
      int length;
      length = (i == 0) ? 30 : 40;
      p = base.copy();
      p.set(0, 32, entry(1, 1, 0, length, 32));
      p.set(1, 32, entry(1, 0, 0, 10, 32));
      commit_verdict(p, $sformatf("%0d symbols at rate code 1, then rate code 0", length), i == 0);
    end
    p = base.copy();
    p.set(0, 33, entry(1, 0, 0, 180, 33));
    p.set(1, 33, entry(1, 1, 0, 10, 33));
    commit_verdict(p, "rate change 8 symbols apart, closer than its guard", 0);
    wait_frames(2);
  endtask

  // Commit requests and check ends around the cutoff
  task automatic test_cutoff_commits();
    bmcd_plan_image p;
    logic [4:0] cause;
    int entry_at;
    longint passed_cycle;
    longint cutoff_cycle;
    longint latency;
    bit passed;
    int offsets[3];
    start_with(full_plan(3, 19, 0));

    // Requests one cycle before, in and one cycle after the cutoff cycle
    offsets = '{-1, 0, 1};
    foreach (offsets[i]) begin
      int first_frame;
      p = full_plan(3, 19, 0);
      wait_index(1000);
      first_frame = model_number;
      request_commit(p, cutoff_index(3, 19) + offsets[i]);
      await_verdict(passed, cause, entry_at, passed_cycle);
      if (!passed) error("plan rejected");
      wait_swap();
      $display("INFO: request at cutoff %0d, plan active from frame %0d", offsets[i], model_number);
      if (model_number != first_frame + 2)
        error($sformatf(
              "plan requested in frame %0d active from frame %0d", first_frame, model_number));
    end

    // Time a check with every read granted
    p = full_plan(3, 19, 0);
    grant_mode = 2;
    wait_index(1000);
    request_commit(p, -1);
    repeat (20) @(negedge clk);
    grant_mode = 1;
    latency = cycle;
    await_verdict(passed, cause, entry_at, passed_cycle);
    latency = passed_cycle - latency;
    wait_swap();
    $display("MEASURE check_cycles %0d", latency);

    // PASSED first set in the cycle after the cutoff cycle, then one cycle later
    for (int offset = 0; offset <= 2; offset++) begin
      int first_frame;
      p = full_plan(3, 19, 0);
      grant_mode = 2;
      wait_index(1000);
      first_frame = model_number;
      request_commit(p, -1);
      wait_index(cutoff_index(3, 19) + offset - int'(latency));
      grant_mode = 1;
      await_verdict(passed, cause, entry_at, passed_cycle);
      cutoff_cycle = frames[$].start + cutoff_index(3, 19);
      if (passed_cycle != cutoff_cycle + offset)
        error($sformatf("PASSED at cutoff %0d, wanted %0d", passed_cycle - cutoff_cycle, offset));
      wait_swap();
      $display("INFO: PASSED at cutoff %0d, plan active from frame %0d", offset, model_number);
      if (model_number != first_frame + (offset <= 1 ? 1 : 2))
        error($sformatf(
              "PASSED at cutoff %0d in frame %0d, plan active from frame %0d",
              offset,
              first_frame,
              model_number
              ));
    end
    grant_mode = 0;
    wait_frames(2);
  endtask

  // Reset in mid-traffic, memories swept clear as csr does
  // Frames finished before the reset are scored here, the cut one is not,
  // because reset also clears the plan that made its bursts.
  task automatic reset_block(int hold);
    @(posedge clk);
    rst_n <= 1'b0;
    commit_request <= 1'b0;
    manual_strobe <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $display("INFO: reset at cycle %0d in frame %0d, held %0d cycles", cycle, model_number, hold);
    check_frames();
    frames.delete();
    desc_count.delete();
    desc_last.delete();
    desc_cycle.delete();
    for (int b = 0; b < 2; b++)
      for (int i = 0; i < 2048; i++) begin
        bank[b][i] = 32'h0;
        bank_bad[b][i] = 1'b0;
      end
    model_active = null;
    model_taken = null;
    candidate = null;
    take_due = 0;
    skip_strobe = 0;
    model_n = 16;
    model_l = 64;
    model_number = -1;
    first_strobe_cycle = -1;
    cfg_n_ts = 6'd16;
    cfg_l_ts = 10'd64;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Strobe or commit request in the first cycle after reset_block returns
  task automatic first_cycle_strobe();
    manual_strobe <= 1'b1;
    @(posedge clk);
    manual_strobe <= 1'b0;
  endtask

  task automatic first_cycle_commit(bmcd_plan_image p);
    for (int i = 0; i < 2048; i++) begin
      bank[shadow_bank][i] = p.entry[i];
      bank_bad[shadow_bank][i] = p.bad[i];
    end
    cfg_n_ts  = 6'(p.n_ts);
    cfg_l_ts  = 10'(p.l_ts);
    candidate = p.copy();
    commit_request <= 1'b1;
    @(posedge clk);
    commit_request <= 1'b0;
  endtask

  // No strobe event and no erasure since the counts were taken
  task automatic expect_quiet(string what, int events_before, int erasures_before);
    $display("INFO: %s, %0d strobe events, %0d erasure descriptors", what,
             strobe_events - events_before, desc_erase_only - erasures_before);
    if (strobe_events != events_before)
      error($sformatf("%s: %0d strobe events", what, strobe_events - events_before));
    if (desc_erase_only != erasures_before)
      error($sformatf("%s: %0d erasure descriptors", what, desc_erase_only - erasures_before));
  endtask

  // The first strobe after power-on and after each reset starts frame 0 quietly
  task automatic test_reset_events();
    int events_before;
    int erasures_before;
    bmcd_plan_image p;
    bit passed;
    logic [4:0] cause;
    int entry_at;
    longint passed_cycle;
    events_before   = strobe_events;
    erasures_before = desc_erase_only;
    start_with(full_plan(3, 19, 0));
    wait_frames(3);
    expect_quiet("power-on reset, first strobe and 4 frames", events_before, erasures_before);

    // Reset while descriptors leave, commit and strobe in the first cycle after it
    wait_index(cutoff_index(3, 19) + 20);
    reset_block($urandom_range(4, 12));
    events_before = strobe_events;
    erasures_before = desc_erase_only;
    p = full_plan(3, 19, 0);
    first_cycle_commit(p);
    await_verdict(passed, cause, entry_at, passed_cycle);
    if (!passed) $fatal(1, "plan committed in the first cycle after reset rejected");
    first_cycle_strobe();
    wait_swap();
    $display("INFO: frame %0d starts under the plan committed after reset", model_number);
    wait_frames(3);
    expect_quiet("reset with a commit pending, first strobe and 4 frames", events_before,
                 erasures_before);

    // Reset in time slot 1, strobe in the first cycle after it, frame 0 at the reset settings
    wait_index(19 * 320 + 2000);
    reset_block($urandom_range(4, 12));
    events_before   = strobe_events;
    erasures_before = desc_erase_only;
    first_cycle_strobe();
    if (status_passed) error("commit passed after reset without a request");
    repeat (100) @(negedge clk);
    commit_expect(full_plan(3, 19, 0), "plan committed in frame 0 at the reset settings", passed);
    if (!passed) error("plan committed in frame 0 rejected");
    $display("INFO: frame %0d starts under the plan committed in frame 0", model_number);
    if (model_number != 1)
      error($sformatf("plan committed in frame 0 active from frame %0d", model_number));
    wait_frames(2);
    expect_quiet("reset, strobe in the first cycle after it, 3 frames", events_before,
                 erasures_before);
  endtask

  // The checker sees an empty active plan after reset and the real one after each swap
  task automatic test_reset_active_plan();
    bmcd_plan_image old_plan;
    bmcd_plan_image first_plan;
    bmcd_plan_image p;
    bmcd_plan_image alternative;
    int first_entry;
    bit passed;
    logic [4:0] cause;
    int entry_at;
    longint passed_cycle;

    // Old plan ends slot 5 at 1.024 Msymbol/s on the frame end, 4 acquisition windows spill
    old_plan = new(4, 24);
    for (int s = 0; s < 4; s++) old_plan.set(1, s, entry(1, 0, 0, 20, s));
    old_plan.set(3, 5, entry(1, 2, 0, 24, 5));
    for (int s = 0; s < 4; s++) old_plan.set(3, 50 + s, entry(3, 0, 0, 90, 50 + s));
    start_with(old_plan);

    // Commit it again so that both halves of the checker's store hold its end
    commit_verdict(old_plan.copy(), "old plan committed again", 1);
    wait_frames(1);
    wait_index(2 * 24 * 320 + 1234);
    reset_block($urandom_range(4, 12));

    // Time slot 0 holds a 4.096 burst in slot 5 and 5 synchronization bursts
    p = new(4, 24);
    for (int s = 0; s < 4; s++) p.set(1, s, entry(1, 0, 0, 20, s));
    p.set(0, 5, entry(1, 0, 0, 20, 5));
    for (int s = 0; s < 5; s++) p.set(0, 40 + s, entry(2, 0, 0, 16, 40 + s));
    if (rules.model_check(p, old_plan, first_entry) != 5'b01100)
      $fatal(1, "first plan after reset does not depend on the active plan being empty");
    first_plan = p;
    first_cycle_commit(p);
    await_verdict(passed, cause, entry_at, passed_cycle);
    if (!passed)
      $fatal(1, "plan committed in the first cycle after reset rejected, cause %b", cause);
    else $display("INFO: plan committed in the first cycle after reset passes");
    first_cycle_strobe();
    wait_swap();
    $display("INFO: frame %0d starts under the plan committed after reset", model_number);

    // Rejected plan whose end would break the next commit
    alternative = p.copy();
    alternative.set(3, 7, entry(1, 2, 0, 24, 7));
    alternative.set(1, 60, entry(1, 0, 0, 10, 60) | 32'h8000_0000);
    commit_verdict(alternative, "malformed plan ending slot 7 at 1.024 Msymbol/s", 0);

    // Checked against the active plan, not the rejected one
    p = p.copy();
    p.set(0, 7, entry(1, 0, 0, 20, 7));
    p.set(3, 8, entry(1, 2, 0, 24, 8));
    if (rules.model_check(p, alternative, first_entry) == 0)
      $fatal(1, "second plan does not depend on the rejected plan's end");
    commit_verdict(p, "4.096 burst in slot 7 time slot 0 after the rejected plan", 1);

    // Slot 8 now ends at 1.024 Msymbol/s, which the plan before did not
    alternative = p.copy();
    alternative.set(3, 8, 32'h0);
    alternative.set(0, 8, entry(1, 0, 0, 20, 8));
    if (rules.model_check(alternative, first_plan, first_entry) != 0)
      $fatal(1, "third plan does not depend on the active plan's end");
    commit_verdict(alternative, "4.096 burst in slot 8 time slot 0 after a 1.024 end", 0);
    p = new(4, 24);
    for (int s = 0; s < 4; s++) p.set(1, s, entry(1, 0, 0, 20, s));
    p.set(0, 7, entry(1, 0, 0, 20, 7));
    p.set(2, 8, entry(1, 0, 0, 20, 8));
    for (int s = 0; s < 4; s++) p.set(3, 50 + s, entry(3, 0, 0, 90, 50 + s));
    commit_verdict(p, "4.096 burst in slot 8 clear of the guard, 4 spilling acquisitions", 1);

    // Active plan now spills 4 windows into time slot 0
    alternative = p.copy();
    for (int s = 50; s < 54; s++) alternative.set(3, s, 32'h0);
    for (int s = 0; s < 5; s++) alternative.set(0, 40 + s, entry(2, 0, 0, 16, 40 + s));
    if (rules.model_check(alternative, null, first_entry) != 0)
      $fatal(1, "fourth plan does not depend on the active plan's spill");
    commit_verdict(alternative, "5 synchronization bursts in time slot 0 after 4 spilling", 0);
    alternative.set(0, 44, 32'h0);
    commit_verdict(alternative, "4 synchronization bursts in time slot 0 after 4 spilling", 1);
    wait_frames(2);
  endtask

  // Commit that must be rejected with this cause and entry, which the model must give too
  task automatic commit_reject(bmcd_plan_image p, string what, logic [4:0] expected_cause,
                               int expected_entry);
    logic [4:0] cause;
    logic [4:0] model_cause;
    int model_entry;
    int entry_at;
    longint passed_cycle;
    bit passed;
    model_cause = rules.model_check(p, model_taken, model_entry);
    if (model_cause != expected_cause || model_entry != expected_entry)
      error($sformatf(
            "%s: model gives cause %b entry %0d, the rule %b entry %0d",
            what,
            model_cause,
            model_entry,
            expected_cause,
            expected_entry
            ));
    request_commit(p, -1);
    await_verdict(passed, cause, entry_at, passed_cycle);
    if (passed) begin
      error($sformatf("%s: passed", what));
      if (model_locked) wait_swap();
      return;
    end
    rejects++;
    if (cause != expected_cause || entry_at != expected_entry)
      error($sformatf(
            "%s: cause %b entry %0d, expected cause %b entry %0d",
            what,
            cause,
            entry_at,
            expected_cause,
            expected_entry
            ));
    else $display("INFO: %s rejected, cause %b entry %0d", what, cause, entry_at);
  endtask

  // Rate-2 synchronization burst of one symbol in time slot 0 of slot s, and a rate-0 data
  // burst in its last time slot that ends too close to that burst of the next frame
  function automatic bmcd_plan_image edge_pair_plan(int n, int slot);
    bmcd_plan_image p;
    p = new(n, 38);
    p.set(0, slot, entry(BMCD_TYPE_SYNC, 2, 0, 1, slot));
    p.set(n - 1, slot, entry(BMCD_TYPE_DATA, 0, 0, BUILD_A != 0 ? 80 : 100, slot));
    return p;
  endfunction

  function automatic string fault_name(bit uncorrectable);
    return uncorrectable ? "uncorrectable" : "malformed";
  endfunction

  // Entry fault in time slot 0 of a slot, malformed by rate code 3 or uncorrectable
  function automatic void break_entry(bmcd_plan_image p, int slot, bit uncorrectable);
    if (uncorrectable) begin
      p.set(0, slot, entry(BMCD_TYPE_DATA, 0, 0, 10, slot));
      p.bad[slot] = 1'b1;
    end else begin
      p.set(0, slot, entry(BMCD_TYPE_DATA, 3, 0, 10, slot));
    end
  endfunction

  // Frame-edge pair fault of slot s with an entry fault in time slot 0 of slot s + 1,
  // which the checker judges in the cycle that flags the pair
  task automatic test_reject_entry_edge();
    localparam logic [4:0] GUARD = 5'b01000;
    int slots[3];
    bmcd_plan_image p;
    bmcd_plan_image active;
    slots = '{9, 0, 62};

    // Active plan empty after reset, every read granted, then three in four
    foreach (slots[i]) begin
      int s;
      s = slots[i];
      for (int n = 2; n <= 3; n++) begin
        grant_mode = 1;
        p = edge_pair_plan(n, s);
        commit_reject(p, $sformatf("N_TS %0d slot %0d edge pair alone", n, s), GUARD,
                      64 * (n - 1) + s);
        for (int uncorrectable = 0; uncorrectable <= 1; uncorrectable++) begin
          logic [4:0] field;
          field = uncorrectable ? 5'b00010 : 5'b00001;
          p = new(n, 38);
          break_entry(p, s + 1, uncorrectable);
          commit_reject(p, $sformatf("N_TS %0d slot %0d entry fault alone", n, s + 1), field,
                        s + 1);
          for (int mode = 1; mode >= 0; mode--) begin
            grant_mode = mode;
            p = edge_pair_plan(n, s);
            break_entry(p, s + 1, uncorrectable);
            commit_reject(p, $sformatf(
                          "N_TS %0d slot %0d edge pair, slot %0d %s, grant mode %0d",
                          n,
                          s,
                          s + 1,
                          fault_name(
                              uncorrectable
                          ),
                          mode
                          ), GUARD | field, 64 * (n - 1) + s);
          end
        end
      end
    end
    grant_mode = 0;

    // Active plan ends the slots with rate-0 data, the new plan starts them at rate code 2
    active = new(3, 38);
    foreach (slots[i])
      active.set(2, slots[i], entry(BMCD_TYPE_DATA, 0, 0, BUILD_A != 0 ? 80 : 100, slots[i]));
    start_with(active);
    foreach (slots[i]) begin
      int s;
      s = slots[i];
      for (int n = 2; n <= 3; n++)
      for (int uncorrectable = 0; uncorrectable <= 1; uncorrectable++) begin
        grant_mode = 1;
        p = new(n, 38);
        p.set(0, s, entry(BMCD_TYPE_SYNC, 2, 0, 1, s));
        break_entry(p, s + 1, uncorrectable);
        commit_reject(p, $sformatf(
                      "N_TS %0d slot %0d after the active tail, slot %0d %s",
                      n,
                      s,
                      s + 1,
                      fault_name(
                          uncorrectable
                      )
                      ), GUARD | (uncorrectable ? 5'b00010 : 5'b00001), 64 * (n - 1) + s);
      end
    end
    grant_mode = 0;
    wait_frames(2);
  endtask

  // Random entry of a slot at one rate code, or at any for -1, or empty
  function automatic logic [31:0] random_entry(int l, int slot, int plan_rate, inout int monitors);
    int kind;
    int rate;
    int capacity;
    kind = $urandom_range(9);
    if (kind < 5) return 32'h0;
    kind = (kind < 8) ? BMCD_TYPE_DATA : (kind == 8) ? BMCD_TYPE_SYNC : BMCD_TYPE_ACQ;
    if (kind != BMCD_TYPE_DATA && monitors >= 3) kind = BMCD_TYPE_DATA;
    if (kind != BMCD_TYPE_DATA) monitors++;
    rate = (plan_rate < 0) ? $urandom_range(2) : plan_rate;
    capacity = (8 * l) / period(rate) - ((BUILD_A != 0 && kind == BMCD_TYPE_DATA) ? 60 : 0);
    if (capacity < 1) return entry(BMCD_TYPE_SYNC, rate, 0, 1, slot);
    return entry(
        kind, rate, $urandom_range(1), $urandom_range(1, capacity > 256 ? 256 : capacity), slot
    );
  endfunction

  // Break one entry, possibly beyond N_TS
  function automatic void random_fault(bmcd_plan_image p);
    int t;
    int s;
    int kind;
    t = $urandom_range(p.n_ts);
    s = $urandom_range(63);
    kind = $urandom_range(4);
    case (kind)
      0: p.set(t, s, entry(BMCD_TYPE_DATA, 3, 0, 10, s));
      1: p.set(t, s, entry(BMCD_TYPE_SYNC, 0, 2 + $urandom_range(1), 10, s));
      2: p.set(t, s, entry(BMCD_TYPE_DATA, 2, 0, 256, s));
      3: p.set(t, s, 32'h0400_0000 << $urandom_range(5));
      default: p.bad[t*64+s] = 1'b1;
    endcase
  endfunction

  // Random plans with field faults, uncorrectable entries and rate changes, committed with
  // random grants, each verdict and entry at fault against the model
  task automatic test_reject_entry_random();
    localparam int COMMITS = 160;
    bmcd_plan_image p;
    bit passed;
    int passes;
    passes = 0;
    p = new(2, 19);
    start_with(p);
    for (int commit = 0; commit < COMMITS; commit++) begin
      int n;
      int l;
      int plan_rate;
      int faults;
      n = $urandom_range(1, 4);
      l = $urandom_range(19, 48);
      plan_rate = ($urandom_range(3) == 0) ? -1 : $urandom_range(2);
      p = new(n, l);
      for (int t = 0; t < n; t++) begin
        int monitors;
        monitors = 0;
        for (int s = 0; s < 64; s++)
        if (s % 3 != 0) p.set(t, s, random_entry(l, s, plan_rate, monitors));
      end

      // No fault in about half the plans
      faults = $urandom_range(2) * $urandom_range(2);
      repeat (faults) random_fault(p);
      grant_mode = $urandom_range(1);
      commit_expect(p, $sformatf("random plan %0d, N_TS %0d L_TS %0d", commit, n, l), passed);
      if (passed) passes++;
    end
    grant_mode = 0;
    $display("MEASURE random_commits %0d passed %0d", COMMITS, passes);
    wait_frames(2);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    $display("INFO: plan bench, test %s, build %s", test_name, BUILD_A != 0 ? "A" : "S");
    for (int b = 0; b < 2; b++)
    for (int i = 0; i < 2048; i++) begin
      bank[b][i] = 32'h0;
      bank_bad[b][i] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    case (test_name)
      "smoke": test_smoke();
      "self_edge_guard": test_self_edge_guard();
      "self_edge_monitor": test_self_edge_monitor();
      "monitor_count": test_monitor_count();
      "relock_early": relock_points(0);
      "relock_late": relock_points(1);
      "relock_long": test_relock_long();
      "relock_join": test_relock_join();
      "relock_after_run": test_relock_after_run();
      "acq_hold": test_acq_hold();
      "early_enable": test_early_enable();
      "double_bit_recheck": test_double_bit_recheck();
      "active_upset": test_active_upset();
      "build_a_gap": test_build_a_gap();
      "build_a_enable": test_build_a_enable();
      "cutoff_commits": test_cutoff_commits();
      "reset_events": test_reset_events();
      "reset_active_plan": test_reset_active_plan();
      "reject_entry_edge": test_reject_entry_edge();
      "reject_entry_random": test_reject_entry_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Let the last frame's descriptors leave, then score
    wait_frames(1);
    repeat (3000) @(posedge clk);
    check_frames();
    if (done_events != swaps)
      error($sformatf("%0d COMMIT_DONE events for %0d swaps", done_events, swaps));
    if (rejected_events != rejects)
      error($sformatf("%0d COMMIT_REJECTED events for %0d rejections", rejected_events, rejects));
    $display("MEASURE ticks %0d", ticks_seen);
    $display("MEASURE descriptors %0d", desc_total);
    $display("MEASURE swaps %0d rejections %0d", swaps, rejects);
    $display("MEASURE strobe_events %0d", strobe_events);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

bind bmcd_plan bmcd_plan_checker plan_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .cutoff     (cutoff),
    .shadow_bank(shadow_bank),
    .issue_bank (issue_bank),
    .pending    (pending_reg),
    .taken      (taken_reg),
    .desc_valid (desc_valid),
    .desc       (desc)
);
