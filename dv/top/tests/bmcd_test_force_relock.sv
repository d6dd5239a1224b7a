// Forced slots around re-locks

// Slots forced on and off while bursts are in flight, across an early and a late strobe
class bmcd_test_force_relock extends bmcd_relock_test;
  int n_ts;
  int l_ts;
  int forced_on;
  int forced_off;
  bit [BMCD_SLOTS-1:0] idle;
  bit [BMCD_SLOTS-1:0] busy;
  // Cycles that the writes of one force change may span
  localparam int FORCE_SPAN = 16;

  function new(bmcd_env env);
    super.new(env, "force_relock");
    n_ts = 3;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = slot_units(24);
    if (!$value$plusargs("forced_on=%d", forced_on)) forced_on = 6;
    if (!$value$plusargs("forced_off=%d", forced_off)) forced_off = 4;
    idle = '0;
    busy = '0;
  endfunction

  // Every slot planned in every time slot, except six idle slots in each lane
  function bmcd_plan_bank force_plan();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int picked;
    int s;
    plan = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 100, 0, 1, 0);
    for (int l = 0; l < 2; l++) begin
      picked = 0;
      while (picked < 6) begin
        s = 32 * l + $urandom % 32;
        if (idle[s]) continue;
        idle[s] = 1;
        picked++;
      end
    end
    foreach (idle[s]) begin
      if (idle[s]) for (int t = 0; t < plan.n_ts; t++) plan.entry[t][s] = '0;
      else busy[s] = 1;
    end
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    return env.generator.finish(plan, "force");
  endfunction

  // Random slots of a set, a count in each lane
  function bit [BMCD_SLOTS-1:0] pick(bit [BMCD_SLOTS-1:0] from, int count);
    bit [BMCD_SLOTS-1:0] chosen;
    int picked;
    int s;
    chosen = '0;
    for (int l = 0; l < 2; l++) begin
      picked = 0;
      for (int tries = 0; tries < 1000 && picked < count; tries++) begin
        s = 32 * l + $urandom % 32;
        if (!from[s] || chosen[s]) continue;
        chosen[s] = 1;
        picked++;
      end
    end
    return chosen;
  endfunction

  // Whether force writes from an edge stay clear of the units arriving in the frame's phase.
  // Units arrive 117 cycles after a tick's unit start, so one can arrive every 40 cycles.
  static function bit clear_of(longint edge_index, longint frame_start);
    longint phase;
    phase = (edge_index - frame_start - 117) % 40;
    if (phase < 0) phase += 40;
    return phase >= 2 && phase + FORCE_SPAN + 4 <= 40;
  endfunction

  // First edge from a target at which the writes meet no arriving unit of the frame running or,
  // just after a frame start, of the frame before
  function longint force_edge(longint target);
    bmcd_frame frame;
    bmcd_frame previous;
    longint edge_index;
    frame = env.schedule.current;
    previous = null;
    foreach (env.schedule.frames[i])
      if (env.schedule.frames[i] == frame && i > 0) previous = env.schedule.frames[i-1];
    edge_index = (target > env.vif.cycle + 4) ? target : env.vif.cycle + 4;
    while (!clear_of(edge_index, frame.start) ||
           (previous != null && edge_index < frame.start + 200 &&
            !clear_of(edge_index, previous.start)))
      edge_index++;
    return edge_index;
  endfunction

  // Force slots from about an edge on
  task force_at(longint target, bit [BMCD_SLOTS-1:0] on, bit [BMCD_SLOTS-1:0] off);
    env.wait_until(force_edge(target));
    env.force_slots(on, off);
  endtask

  // Off across two descriptor issues of one frame, so the next descriptor of each slot is replaced
  task replace_round(bit [BMCD_SLOTS-1:0] off);
    bmcd_frame frame;
    frame = env.schedule.current;
    $display("INFO replacement round in frame %0d", frame.number);
    force_at(frame.slot_start(0) + 2000, '0, off);
    force_at(frame.slot_start(2) + (ISSUE_OFFSET + 1) * BMCD_UNIT_CYCLES + 300, '0, '0);
    next_frame();
  endtask

  // Forces in the first time slot, an early strobe in the second, and force changes in the
  // first units after the re-lock. Just before the cut every other slot goes on as well, so the
  // lanes have a full list when the pulse comes and are still busy with its flush blocks when the
  // cut unit arrives. They go back before that arrival, because a full lane during the erasure
  // run can overflow the erasure queue.
  task early_round(bit [BMCD_SLOTS-1:0] on, bit [BMCD_SLOTS-1:0] off);
    bmcd_frame frame;
    bmcd_frame next;
    longint cut_edge;
    frame = env.schedule.current;

    // The pulse comes in the first cycles after a unit arrives at the lanes, so the lanes turn
    // the rest of it into flush blocks and are still busy when the cut unit arrives
    cut_edge = frame.slot_start(1) + BMCD_UNIT_CYCLES * (1 + $urandom % (l_ts - 2)) + 118 +
        $urandom % 20;
    $display("INFO early round in frame %0d, cut at edge %0d", frame.number, cut_edge);
    force_at(frame.slot_start(0) + 2000, on, off);
    clear_beam_from(cut_edge);
    place_slots(frame.plan, frame.number + 1, cut_edge, 1, n_ts - 1);
    env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.expected_end() - cut_edge));
    force_at(cut_edge - 170, ~off, off);
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    next = env.schedule.current;
    force_at(cut_edge + 30, on, off);

    // Half the forced-off slots come back and more idle slots go on while the flush runs, then
    // all forces end
    force_at(next.start + 200, on | pick(idle & ~on, 2), off & pick(off, forced_off / 2));
    force_at(next.start + 3 * BMCD_UNIT_CYCLES, '0, '0);
    next_frame();
    next_frame();
  endtask

  // Forces before a missing strobe, a late strobe into the flywheel frame, and the forces
  // released after it
  task late_round(bit [BMCD_SLOTS-1:0] on, bit [BMCD_SLOTS-1:0] off);
    bmcd_frame frame;
    bmcd_frame flywheel;
    longint shift;
    frame = env.schedule.current;
    shift = frame.plan.frame_cycles() / 2 + $urandom % BMCD_UNIT_CYCLES;
    $display("INFO late round after frame %0d, %0d cycles late", frame.number, shift);
    env.strobe.set(frame.number + 1, STROBE_LATE, int'(shift));
    env.strobe.set(frame.number + 2, STROBE_ON_TIME);
    place_slots(frame.plan, frame.number + 1, frame.expected_end(), 0,
                int'(shift / (frame.plan.l_ts * BMCD_UNIT_CYCLES)));
    force_at(frame.slot_start(1) + 1500, on, off);
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    flywheel = env.schedule.current;
    while (env.schedule.current == flywheel) @(posedge env.vif.clk);
    force_at(env.schedule.current.start + BMCD_UNIT_CYCLES + 100, '0, '0);
    next_frame();
    next_frame();
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bit [BMCD_SLOTS-1:0] on;
    bit [BMCD_SLOTS-1:0] off;
    int value;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = force_plan();
    $display("INFO %s, idle slots %016h", plan.describe(), idle);
    start_traffic(plan);
    next_frame();

    // Every burst the rounds touch needs a record with the cause the model gives it
    env.scoreboard.extra_causes |= 1 << BMCD_CAUSE_PLAN_ERROR;
    foreach (env.scoreboard.expects[k])
      env.scoreboard.expects[k].allowed |= 1 << BMCD_CAUSE_PLAN_ERROR;

    replace_round(pick(busy, 2));
    on = pick(idle, forced_on / 2) | pick(busy, forced_on - forced_on / 2);
    off = pick(busy & ~on, forced_off);
    early_round(on, off);
    on = pick(idle, forced_on / 2) | pick(busy, forced_on - forced_on / 2);
    off = pick(busy & ~on, forced_off);
    late_round(on, off);
    next_frame();

    env.check_counters();
    score_all(env.schedule.current.start);
    check_soft_counters(0);
    env.regs.read_counter(REG_SOFT_PLAN_ERROR, value);
    $display("MEASURE SOFT_PLAN_ERROR %0d plan_error_records %0d replaced %0d", value,
             env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR], env.chain.post.replaced);
    if (value != env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR])
      fail($sformatf("SOFT_PLAN_ERROR is %0d, %0d plan error records arrived", value,
                     env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR]));
    if (env.chain.post.replaced < 4)
      fail($sformatf("only %0d descriptors replaced in forced-off slots", env.chain.post.replaced));
    if (env.chain.lane_waits == 0) fail("no unit waited for a busy lane");
  endtask

  // Every record compared with the model, and none left open to overflow
  task score_all(longint horizon);
    int uncompared;
    env.finish(horizon, 1);
    uncompared = 0;
    foreach (env.scoreboard.expects[k])
      if (env.scoreboard.expects[k].record != null && !env.scoreboard.expects[k].compared) begin
        uncompared++;
        fail($sformatf("record of burst %s not compared with the model", k));
      end
    $display("MEASURE force_relock_records %0d compared %0d uncompared %0d undecided %0d",
             env.scoreboard.records, env.scoreboard.compared, uncompared,
             env.scoreboard.overflow_undecided);
    if (env.scoreboard.overflow_undecided != 0)
      fail($sformatf("%0d records open to overflow with the decoder ready",
                     env.scoreboard.overflow_undecided));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass
