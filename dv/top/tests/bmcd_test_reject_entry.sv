// Reject entry tests

// Faults that the random plans draw
typedef enum int {
  FAULT_RESERVED,
  FAULT_RATE,
  FAULT_MODULATION,
  FAULT_LENGTH,
  FAULT_UNCORRECTABLE,
  FAULT_MONITOR,
  FAULT_GUARD,
  FAULT_GUARD_WRAP,
  FAULT_GUARD_ACTIVE,
  FAULT_GAP,
  FAULT_EDGE_PAIR
} bmcd_reject_fault_e;

localparam int REJECT_FAULT_KINDS = 11;

class bmcd_reject_entry_test extends bmcd_test;
  function new(bmcd_env env, string name);
    super.new(env, name);
  endfunction

  // Write the shadow. The image keeps no error flag, so an entry written with an error is marked
  // as differing from every plan, and the next write of the shadow replaces it.
  task write_plan(bmcd_plan_bank plan);
    write_shadow(plan);
    foreach (plan.broken[t, s]) if (plan.broken[t][s]) shadow_image.entry[t][s] = ~plan.entry[t][s];
  endtask

  // Wait past the cutoff when a commit could still be under check there, because the schedule
  // model cannot tell whether a passing commit is taken in that window
  task clear_of_cutoff(bmcd_plan_bank plan);
    longint cutoff;
    if (env.schedule.current == null) return;
    cutoff = env.schedule.current.cutoff();
    if (env.vif.cycle + 1 + 64 * plan.n_ts + CHECK_SLACK + 200 >= cutoff &&
        env.vif.cycle + 1 < cutoff + 6)
      env.wait_until(cutoff + 8);
  endtask

  // Slot s: a rate-2 synchronization burst of one symbol in time slot 0 and a long rate-0 data
  // burst in the last time slot, so that only the pair across the frame edge breaks the guard
  function void edge_pair(bmcd_plan_bank plan, int s, int data_length);
    plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_SYNC, 2, BMCD_MOD_QPSK, 1, 100 + s);
    plan.entry[plan.n_ts-1][s] =
        bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, data_length, 200 + s);
  endfunction

  // Malformed or uncorrectable entry in time slot 0 of a slot
  function void entry_fault(bmcd_plan_bank plan, int s, bit uncorrectable);
    plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, 8, 300 + s);
    if (uncorrectable) plan.broken[0][s] = 1;
    else plan.entry[0][s][BMCD_PLAN_RATE_LSB+:BMCD_RATE_W] = 2'd3;
  endfunction
endclass

// Frame-edge pair fault of slot s with an entry fault in time slot 0 of slot s + 1
class bmcd_test_reject_entry_edge extends bmcd_reject_entry_test;
  function new(bmcd_env env);
    super.new(env, "reject_entry_edge");
  endfunction

  task run_case(int n_ts, int s, bit uncorrectable, output bit good);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    bit [31:0] status;
    bit passed;
    string fault;
    int rule_cause;
    int rule_entry;
    good  = 0;
    fault = uncorrectable ? "uncorrectable" : "malformed";
    plan  = new(n_ts, 38);
    edge_pair(plan, s, BUILD_A ? 80 : 100);
    entry_fault(plan, s + 1, uncorrectable);
    plan = env.generator.finish(
        plan, $sformatf("edge pair in slot %0d, %s in slot %0d", s, fault, s + 1));

    // Expected from the rule: the slot's entry in the last time slot comes first in reading order
    rule_cause = (1 << CAUSE_RATE_GUARD) |
        (1 << (uncorrectable ? CAUSE_UNCORRECTABLE : CAUSE_MALFORMED));
    rule_entry = 64 * (n_ts - 1) + s;
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (result.causes != rule_cause || result.first_entry != rule_entry || result.doubtful)
      fail($sformatf(
           "model gives causes %02h entry %0d%s for %s, the rule %02h entry %0d",
           result.causes,
           result.first_entry,
           result.doubtful ? " (doubtful)" : "",
           plan.describe(),
           rule_cause,
           rule_entry
           ));

    write_plan(plan);
    commit_plan(plan, passed);
    if (passed) begin
      fail($sformatf("model passes %s", plan.describe()));
      return;
    end
    status = env.verdict_status;
    $display("INFO N_TS %0d slot %0d %s: REJECT_CAUSE %02h REJECT_ENTRY %0d, rule %02h and %0d",
             n_ts, s, fault, status[12:8], status[26:16], rule_cause, rule_entry);
    if (int'(status[12:8]) != rule_cause)
      fail($sformatf(
           "N_TS %0d slot %0d: REJECT_CAUSE %02h, the rule gives %02h",
           n_ts,
           s,
           status[12:8],
           rule_cause
           ));
    if (int'(status[26:16]) != rule_entry)
      fail($sformatf(
           "N_TS %0d slot %0d: REJECT_ENTRY %0d, the rule gives %0d",
           n_ts,
           s,
           status[26:16],
           rule_entry
           ));
    good = int'(status[12:8]) == rule_cause && int'(status[26:16]) == rule_entry;
  endtask

  virtual task body();
    int slots[4] = '{9, 0, 31, 62};
    int cases;
    int good_cases;
    bit good;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    env.strobe.first_strobe = env.vif.cycle + 100;
    cases = 0;
    good_cases = 0;

    // Every commit is rejected, so the active plan stays empty
    for (int n_ts = 2; n_ts <= 3; n_ts++)
      foreach (slots[i])
        for (int uncorrectable = 0; uncorrectable < 2; uncorrectable++) begin
          run_case(n_ts, slots[i], uncorrectable, good);
          cases++;
          if (good) good_cases++;
        end
    $display("MEASURE reject_entry_edge cases %0d as the rule %0d entries compared %0d", cases,
             good_cases, env.entries_compared);
    if (env.entries_compared != cases)
      fail($sformatf(
           "%0d REJECT_ENTRY values compared with the model for %0d cases",
           env.entries_compared,
           cases
           ));
    env.check_counters();
    env.finish(env.schedule.current.start, 0);
  endtask
endclass

// Random plans with faults of every kind, each verdict compared with the model
class bmcd_test_reject_entry_random extends bmcd_reject_entry_test;
  int commits;
  int l_ts;
  int drawn[REJECT_FAULT_KINDS];
  int cause_counts[5];
  int first_counts[5];
  int edge_named;
  int passes;
  int rejects;
  int redraws;

  function new(bmcd_env env);
    super.new(env, "reject_entry_random");
    if (!$value$plusargs("commits=%d", commits)) commits = 300;
    l_ts = BUILD_A ? slot_units(24) : 38;
    foreach (drawn[i]) drawn[i] = 0;
    foreach (cause_counts[i]) cause_counts[i] = 0;
    foreach (first_counts[i]) first_counts[i] = 0;
    edge_named = 0;
    passes = 0;
    rejects = 0;
    redraws = 0;
  endfunction

  // Rate other than the given one
  static function int other_rate(int rate);
    return (rate + 1 + $urandom % 2) % 3;
  endfunction

  function bit [31:0] data(bmcd_plan_bank plan, int rate, int length);
    return bmcd_entry::pack(BMCD_TYPE_DATA, rate, $urandom % 2, length, $urandom % 4096);
  endfunction

  function int slot_rate(bmcd_plan_bank plan, int s);
    int rate;
    rate = plan.slot_rate(s);
    return (rate < 0) ? $urandom % 3 : rate;
  endfunction

  function void clear_slot(bmcd_plan_bank plan, int s);
    for (int t = 0; t < PLAN_TIME_SLOTS; t++) begin
      plan.entry[t][s]  = '0;
      plan.broken[t][s] = 0;
    end
  endfunction

  // One fault of a kind at a random place
  function void add_fault(bmcd_plan_bank plan, bmcd_plan_bank active, bmcd_reject_fault_e kind);
    int t;
    int s;
    int rate;
    int count;
    int length;
    t = $urandom % plan.n_ts;
    s = $urandom % BMCD_SLOTS;
    case (kind)
      FAULT_RESERVED: plan.entry[t][s][BMCD_PLAN_RSVD_LSB+$urandom%6] = 1'b1;
      FAULT_RATE: begin
        plan.entry[t][s] = data(plan, 0, 1 + $urandom % 8);
        plan.entry[t][s][BMCD_PLAN_RATE_LSB+:BMCD_RATE_W] = 2'd3;
      end
      FAULT_MODULATION: begin
        plan.entry[t][s] = data(plan, slot_rate(plan, s), 1 + $urandom % 8);
        plan.entry[t][s][BMCD_PLAN_MOD_LSB+:BMCD_MOD_W] = 2'(2 + $urandom % 2);
      end
      FAULT_LENGTH: begin
        // One symbol more than the time slot holds, at a rate whose capacity the field can pass
        rate = slot_rate(plan, s);
        while (plan.data_capacity(rate) >= BMCD_MAX_BURST) rate++;
        length = plan.data_capacity(rate) + 1 + $urandom % 4;
        if (length > BMCD_MAX_BURST) length = BMCD_MAX_BURST;
        plan.entry[t][s] = data(plan, rate, length);
      end
      FAULT_UNCORRECTABLE: plan.broken[t][s] = 1;
      FAULT_MONITOR: begin
        // Seven to ten short windows in one time slot, so the count passes eight only sometimes
        count = 7 + $urandom % 4;
        for (int k = 0; k < count; k++) begin
          s = $urandom % BMCD_SLOTS;
          plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_SYNC, slot_rate(plan, s), BMCD_MOD_QPSK, 16,
                                              $urandom % 4096);
        end
      end
      FAULT_GUARD: begin
        t = (plan.n_ts > 1) ? $urandom % (plan.n_ts - 1) : 0;
        rate = slot_rate(plan, s);
        plan.entry[t][s] = data(plan, rate, plan.data_capacity(rate));
        plan.entry[(t+1)%plan.n_ts][s] = data(plan, other_rate(rate), 4);
      end
      FAULT_GUARD_WRAP: begin
        rate = slot_rate(plan, s);
        plan.entry[plan.n_ts-1][s] = data(plan, rate, plan.data_capacity(rate));
        plan.entry[0][s] = data(plan, other_rate(rate), 4);
      end
      FAULT_GUARD_ACTIVE: begin
        // The slot's only burst follows the active plan's last one at another rate
        rate = bmcd_plan_generator::last_rate(active, s);
        if (rate < 0 || rate > 2) rate = $urandom % 3;
        clear_slot(plan, s);
        plan.entry[0][s] = data(plan, other_rate(rate), 4);
      end
      FAULT_GAP: begin
        // The longest data burst leaves 4 symbols before the next burst at its own rate, too
        // little in build A and nothing to fault in build S
        rate = slot_rate(plan, s);
        plan.entry[t][s] = data(plan, rate, plan.data_capacity(rate));
        plan.entry[(t+1)%plan.n_ts][s] = data(plan, rate, 4);
      end
      default: begin
        s = $urandom % (BMCD_SLOTS - 1);
        clear_slot(plan, s);
        clear_slot(plan, s + 1);
        edge_pair(plan, s, plan.data_capacity(0));
        entry_fault(plan, s + 1, $urandom % 2);
      end
    endcase
  endfunction

  // A copy of the base with a few faults, or none; the draw repeats on a doubtful guard
  function bmcd_plan_bank faulty_plan(bmcd_plan_bank base, bmcd_plan_bank active);
    bmcd_check_result result;
    bmcd_plan_bank plan;
    int kinds[$];
    int faults;
    for (int attempt = 0; attempt < 100; attempt++) begin
      plan = base.copy();
      kinds.delete();
      faults = ($urandom % 100 < 4) ? 0 : 1 + $urandom % 3;
      for (int i = 0; i < faults; i++) begin
        kinds.push_back($urandom % REJECT_FAULT_KINDS);
        add_fault(plan, active, bmcd_reject_fault_e'(kinds[$]));
      end
      result = bmcd_plan_checker::check(plan, active);
      if (result.doubtful) begin
        redraws++;
        continue;
      end
      foreach (kinds[i]) drawn[kinds[i]]++;
      return env.generator.finish(plan, $sformatf("%0d faults", faults));
    end
    $fatal(1, "%s: every draw sits on a doubtful rate guard", name);
    return null;
  endfunction

  // Base plan at the rates of the active plan, with N_TS taking 1, 2 and 3 in turn
  function bmcd_plan_bank next_base(bmcd_plan_bank active, int number);
    return env.generator.valid_plan(active, 1 + number % 3, l_ts, 30, 0, 1, 0);
  endfunction

  function void tally(bmcd_check_result result);
    if (result.passed()) begin
      passes++;
      return;
    end
    rejects++;
    for (int c = 0; c < 5; c++) if (result.causes[c]) cause_counts[c]++;
    first_counts[result.first_cause]++;
    if (result.first_edge) edge_named++;
  endfunction

  virtual task body();
    bmcd_plan_bank base;
    bmcd_plan_bank plan;
    bmcd_check_result result;
    string names[5] = '{"malformed", "uncorrectable", "monitor", "rate_guard", "gap"};
    bmcd_reject_fault_e kind;
    bit passed;
    int compared;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    base = env.generator.valid_plan(env.schedule.active, 3, l_ts, 30, 0, 0, 0);
    start_traffic(base);
    compared = env.entries_compared;

    for (int i = 0; i < commits; i++) begin
      // A fresh base now and then, so that the active plan changes under the edge pairs
      if (i % 40 == 39) begin
        base = next_base(env.schedule.active, i / 40);
        plan = base;
      end else begin
        plan = faulty_plan(base, env.schedule.active);
      end
      result = bmcd_plan_checker::check(plan, env.schedule.active);
      if (result.doubtful) $fatal(1, "%s: plan %0d is doubtful", name, plan.generation);
      write_plan(plan);
      clear_of_cutoff(plan);
      commit_plan(plan, passed);
      tally(result);
      if (passed) begin
        while (env.schedule.busy()) next_frame();
        base = plan;
      end
      if (i % 25 == 24)
        $display(
            "INFO %0d commits, %0d passed, %0d rejected at edge %0d",
            i + 1,
            passes,
            rejects,
            env.vif.cycle + 1
        );
    end

    compared = env.entries_compared - compared;
    $display("MEASURE reject_entry_random commits %0d passed %0d rejected %0d entries_compared %0d",
             commits, passes, rejects, compared);
    foreach (names[c])
      $display(
          "MEASURE cause %s in %0d rejections, first entry from it in %0d",
          names[c],
          cause_counts[c],
          first_counts[c]
      );
    $display("MEASURE first entry from a pair across the frame edge in %0d, doubtful redraws %0d",
             edge_named, redraws);
    for (int k = 0; k < REJECT_FAULT_KINDS; k++) begin
      kind = bmcd_reject_fault_e'(k);
      $display("MEASURE fault %s drawn %0d", kind.name(), drawn[k]);
    end
    if (compared != rejects) fail($sformatf("%0d of %0d rejections compared", compared, rejects));
    if (passes == 0) fail("no commit passed");
    if (rejects < commits / 2)
      fail($sformatf("only %0d of %0d commits rejected", rejects, commits));
    foreach (names[c])
      if (cause_counts[c] == 0 && !(c == CAUSE_GAP && !BUILD_A))
        fail($sformatf("no rejection for %s", names[c]));
    while (env.schedule.busy()) next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass
