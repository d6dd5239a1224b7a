// Strobe fault and re-lock tests

// Cause that a planned data burst must end with, or one left to the model
typedef enum int {
  RULE_CLEAN,
  RULE_RELOCK,
  RULE_MODEL
} bmcd_cause_rule_e;

// Time from a unit's end to the flush that can abort its bursts, with room to spare
localparam int FLUSH_MARGIN = 2 * BMCD_UNIT_CYCLES + 200;

// Cause rules of the re-lock description that hold whatever the lane and run timing, applied to
// every planned data burst on top of the model comparison
class bmcd_relock_judge;
  bmcd_env env;
  int rules[3];
  int outcomes[3][8];
  int errors;

  function new(bmcd_env env);
    this.env = env;
    foreach (rules[i]) rules[i] = 0;
    foreach (outcomes[i, j]) outcomes[i][j] = 0;
    errors = 0;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 40) $display("ERROR: relock judge: %s", text);
  endfunction

  function int index_of(bmcd_frame frame);
    foreach (env.schedule.frames[i]) if (env.schedule.frames[i] == frame) return i;
    return -1;
  endfunction

  // Beam cycle of the sample that completes tick n of a frame
  static function longint tick_cycle(bmcd_frame frame, longint tick);
    return frame.start + BMCD_TICK_CYCLES * tick + BMCD_TICK_POINT;
  endfunction

  // Issue point j of a frame, which issues time slot j + 1
  static function longint issue_point(bmcd_frame frame, int j);
    return frame.start + longint'(j * frame.plan.l_ts + ISSUE_OFFSET) * BMCD_UNIT_CYCLES;
  endfunction

  // Erasure run of a re-lock that meets no earlier run, worked out from the plan description
  // alone. Gives the cycle in which its last read is answered, the new frame's time slots 1 to
  // joined that it swallows, and the erasures it issues.
  function void erasure_run(int i, output longint finish, output int joined, output int erased);
    bmcd_frame frame;
    bmcd_frame cut;
    longint read;
    int passed;
    int first;
    frame = env.schedule.frames[i];
    cut = env.schedule.frames[i-1];
    read = frame.start + 2;
    finish = -1;
    joined = 0;
    erased = 0;

    // Issue points of the cut frame before the strobe. The last one may still be reading, and
    // the run then goes on with its reads.
    passed = 0;
    while (passed < cut.plan.n_ts && issue_point(cut, passed) < frame.start) passed++;
    first = BMCD_SLOTS;
    if (passed > 0) begin
      first = int'(frame.start + 2 - issue_point(cut, passed - 1) - ISSUE_LEAD);
      if (first < 0) first = 0;
      if (first < BMCD_SLOTS) read = issue_point(cut, passed - 1) + ISSUE_FIRST_READ + first;
    end
    if (passed == cut.plan.n_ts) begin
      if (first < BMCD_SLOTS) run_slot(frame.plan, 0, first, read, finish, erased);
      return;
    end
    if (first < BMCD_SLOTS) run_slot(cut.plan, passed, first, read, finish, erased);
    for (int t = passed + 1; t < cut.plan.n_ts; t++) run_slot(cut.plan, t, 0, read, finish, erased);
    run_slot(frame.plan, 0, 0, read, finish, erased);

    // Issue points of the new frame whose reads would start while the run is active join it
    for (int t = 1; t < frame.plan.n_ts; t++) begin
      if (issue_point(frame, t - 1) + 1 > finish) break;
      if (read < issue_point(frame, t - 1) + 1) read = issue_point(frame, t - 1) + 1;
      run_slot(frame.plan, t, 0, read, finish, erased);
      joined = t;
    end
  endfunction

  // Entries first to 63 of one time slot read by a run, 8 cycles for every planned one
  static function void run_slot(bmcd_plan_bank plan, int t, int first, ref longint read,
                                ref longint finish, ref int erased);
    for (int s = first; s < BMCD_SLOTS; s++) begin
      finish = read + ISSUE_READ_LATENCY;
      if (bmcd_entry::kind(plan.entry[t][s]) == BMCD_TYPE_EMPTY) read++;
      else begin
        read += RUN_SPACING;
        erased++;
      end
    end
  endfunction

  // Cause the burst must end with, from its own frame start and the next re-lock
  function bmcd_cause_rule_e rule(bmcd_expect item);
    bmcd_frame frame;
    bmcd_frame other;
    longint first_tick;
    longint last_cycle;
    longint lag_tick;
    longint settled;
    int index;
    int rate;
    int ticks;
    int length;
    int delay;
    frame = item.frame;
    index = index_of(frame);
    rate = bmcd_entry::rate(item.entry);
    ticks = bmcd_entry::symbol_ticks(rate);
    length = bmcd_entry::length(item.entry);
    delay = bmcd_plan_checker::chain_delay(rate);
    first_tick = longint'(item.time_slot) * frame.plan.slot_ticks();

    // A build A burst sends its preamble and unique word first and decides its
    // last symbols from pairs up to 15 symbols after its planned end
    last_cycle = tick_cycle(frame, first_tick + longint'((BUILD_A ? PREAMBLE_HEADER : 0) + length - 1)
                            * ticks + delay);
    lag_tick = first_tick + longint'(length - 1 + env.chain.decision_lag()) * ticks + delay;
    settled = frame.start + BMCD_UNIT_CYCLES * (lag_tick / BMCD_UNIT_TICKS + 1) + FLUSH_MARGIN;

    // Entries that an erasure run issued
    if (env.chain.run_erased(frame.epoch, frame.number, item.time_slot, item.slot))
      return RULE_RELOCK;

    // The first re-lock after the frame start cuts the burst or may abort its lag
    for (int i = index + 1; i < env.schedule.frames.size(); i++) begin
      other = env.schedule.frames[i];
      if (other.epoch != frame.epoch) break;
      if (!other.relock) continue;
      if (last_cycle >= other.start) return RULE_RELOCK;
      if (settled >= other.start) return RULE_MODEL;
      break;
    end
    return RULE_CLEAN;
  endfunction

  // Header-only record of a re-lock erasure
  function void check_erasure(bmcd_record record);
    if (record.esn0 != 0 || record.marked != 0 || record.llr_count != 0)
      error($sformatf("relock erasure with Es/N0, marks or LLRs: %s", record.describe()));
    if ((record.flags & (1 << BMCD_FLAG_RELOCK)) == 0 || (record.flags & (1 << BMCD_FLAG_PLAN_ERROR)) != 0)
      error($sformatf("relock erasure flags %h: %s", record.flags, record.describe()));
  endfunction

  // Bursts up to the horizon, and every burst of a frame cut before it
  static function bit counted(bmcd_expect item, longint horizon);
    if (item.frame.slot_start(item.time_slot) <= horizon) return 1;
    return item.frame.cut && item.frame.stop >= 0 && item.frame.stop <= horizon;
  endfunction

  // Every record up to the horizon against its rule. The scoreboard has compared each one with
  // the model, so a burst left to the model needs nothing more.
  function void check(longint horizon);
    bmcd_expect item;
    bmcd_cause_rule_e verdict;
    int cause;
    foreach (env.scoreboard.expects[k]) begin
      item = env.scoreboard.expects[k];
      if (!counted(item, horizon)) continue;
      verdict = rule(item);
      rules[verdict]++;

      // The scoreboard stops at the horizon, which the unplayed time slots of a cut frame pass
      if (item.count > 1)
        $display("INFO burst %s had %0d records, the first from edge %0d: %s", k, item.count,
                 item.record.first_edge, item.record.describe());
      if (item.record == null) begin
        if (item.frame.slot_start(item.time_slot) > horizon)
          error($sformatf("no record for burst %s of a cut frame", k));
        continue;
      end
      cause = item.record.cause;
      outcomes[verdict][cause]++;
      if (verdict == RULE_RELOCK && cause != BMCD_CAUSE_RELOCK)
        error($sformatf("cause %0d, the burst cannot complete before its re-lock: %s", cause,
                        item.record.describe()));
      if (verdict == RULE_CLEAN && cause != BMCD_CAUSE_NONE)
        error($sformatf("cause %0d, no re-lock reaches the burst: %s", cause,
                        item.record.describe()));
      if (cause == BMCD_CAUSE_RELOCK) check_erasure(item.record);
      if (!item.compared) error($sformatf("record of burst %s not compared with the model", k));
    end
    $display("MEASURE rule_clean %0d rule_relock %0d rule_model %0d", rules[RULE_CLEAN],
             rules[RULE_RELOCK], rules[RULE_MODEL]);
    $display("MEASURE model_none %0d model_relock %0d", outcomes[RULE_MODEL][BMCD_CAUSE_NONE],
             outcomes[RULE_MODEL][BMCD_CAUSE_RELOCK]);
  endfunction
endclass

// Shared steps of the re-lock tests
class bmcd_relock_test extends bmcd_test;
  bmcd_relock_judge judge;

  function new(bmcd_env env, string name);
    super.new(env, name);
    judge = new(env);
  endfunction

  // Take off the beam every burst that starts at or after an edge
  function void clear_beam_from(longint cut_edge);
    bmcd_burst kept[$];
    foreach (env.beam.pending[i])
      if (BMCD_TICK_CYCLES * env.beam.pending[i].start_tick() < cut_edge - BMCD_TICK_CYCLES)
        kept.push_back(env.beam.pending[i]);
    env.beam.pending = kept;
    kept.delete();
    foreach (env.beam.active[i])
      if (BMCD_TICK_CYCLES * env.beam.active[i].start_tick() < cut_edge - BMCD_TICK_CYCLES)
        kept.push_back(env.beam.active[i]);
    env.beam.active = kept;
  endfunction

  // Put time slots first to last of a plan on the beam as frame number from an edge
  function void place_slots(bmcd_plan_bank plan, int number, longint start, int first, int last);
    bmcd_plan_bank part;
    part = plan.copy();
    foreach (part.entry[t, s]) if (t < first || t > last) part.entry[t][s] = '0;
    env.place_frame(part, number, start);
  endfunction

  // Drop and relock counters against the records seen
  task check_soft_counters(bit drops_allowed);
    int value;
    env.regs.read_counter(REG_SOFT_DROPPED, value);
    $display("MEASURE SOFT_DROPPED %0d", value);
    if (!drops_allowed && value != 0) fail($sformatf("%0d records dropped with the decoder ready", value));
    env.regs.read_counter(REG_SOFT_RELOCK, value);
    $display("MEASURE SOFT_RELOCK %0d relock_records %0d", value,
             env.scoreboard.erasures[BMCD_CAUSE_RELOCK]);
    if (value != env.scoreboard.erasures[BMCD_CAUSE_RELOCK])
      fail($sformatf("SOFT_RELOCK is %0d, %0d relock records arrived", value,
                     env.scoreboard.erasures[BMCD_CAUSE_RELOCK]));
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, value);
    $display("MEASURE CNT_RELOCK_ERASURES %0d", value);
  endtask

  // Score the run, then apply the cause rules
  task score(longint horizon);
    env.finish(horizon, 1);
    judge.check(horizon);
    errors += judge.errors;
  endtask
endclass

// Early, late and missing strobes at random points, a new plan every frame, every slot busy
class bmcd_test_strobe_faults extends bmcd_relock_test;
  int frames;
  int n_ts;
  int l_ts;
  int drawn[4];
  // Early strobe after the cutoff, armed once the next frame's plan is settled
  longint early_edge;

  function new(bmcd_env env);
    super.new(env, "strobe_faults");
    if (!$value$plusargs("frames=%d", frames)) frames = 14;
    if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = 2 + $urandom % 3;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 19 + $urandom % 8;
    foreach (drawn[i]) drawn[i] = 0;
    early_edge = -1;
  endfunction

  // Cycles around a cutoff that a strobe must avoid, so the commit decision is read back first
  static function bit near_cutoff(longint at, longint cutoff);
    return at >= cutoff - 2 && at <= cutoff + 60;
  endfunction

  // Draw the strobe that ends this frame
  function void draw_fault(bmcd_frame frame, bit quiet);
    bmcd_strobe_e kind;
    longint span;
    longint cut_edge;
    longint earliest;
    longint shift;
    longint flywheel_cutoff;
    int next;
    int pick;
    next = frame.number + 1;
    if (env.strobe.plan_kind.exists(next)) return;
    span = frame.plan.frame_cycles();
    pick = $urandom % 100;
    kind = quiet ? STROBE_ON_TIME : (pick < 35) ? STROBE_ON_TIME : (pick < 50) ? STROBE_MISSING :
        (pick < 80) ? STROBE_EARLY : STROBE_LATE;
    drawn[kind]++;
    case (kind)
      STROBE_EARLY: begin
        // A long shadow write can leave the loop late in the frame
        earliest = env.vif.cycle + 500;
        if (earliest < frame.start + 200) earliest = frame.start + 200;
        if (earliest > frame.expected_end() - 400) begin
          env.strobe.set(next, STROBE_ON_TIME);
          return;
        end
        do cut_edge = earliest + $urandom % int'(frame.expected_end() - 200 - earliest);
        while (near_cutoff(cut_edge, frame.cutoff()));
        shift = frame.expected_end() - cut_edge;
        $display("INFO frame %0d will be cut at edge %0d, %0d cycles early", frame.number, cut_edge, shift);
        if (cut_edge < frame.cutoff()) begin
          clear_beam_from(cut_edge);
          place_slots(env.schedule.active, next, cut_edge, 1, frame.plan.n_ts - 1);
          env.strobe.set(next, STROBE_EARLY, int'(shift));
        end else early_edge = cut_edge;
      end
      STROBE_LATE: begin
        flywheel_cutoff = frame.cutoff() - frame.start;
        do shift = 200 + $urandom % int'(span - 1200);
        while (near_cutoff(shift, flywheel_cutoff));
        $display("INFO frame %0d will start from the flywheel and be cut %0d cycles later", next, shift);
        env.strobe.set(next, STROBE_LATE, int'(shift));
        env.strobe.set(next + 1, STROBE_ON_TIME);
      end
      default: env.strobe.set(next, kind);
    endcase
  endfunction

  // Once the cutoff has settled the next plan, arm an early strobe or fill a flywheel frame
  function void after_cutoff(bmcd_frame frame);
    longint shift;
    int next;
    next = frame.number + 1;
    if (early_edge >= 0) begin
      if (early_edge <= env.vif.cycle + 8) begin
        $display("INFO early strobe at edge %0d dropped, the cutoff read ran past it", early_edge);
        env.strobe.set(next, STROBE_ON_TIME);
      end else begin
        clear_beam_from(early_edge);
        place_slots(frame.next_plan, next, early_edge, 1, frame.next_plan.n_ts - 1);
        env.strobe.set(next, STROBE_EARLY, int'(frame.expected_end() - early_edge));
      end
      early_edge = -1;
    end
    if (env.strobe.plan_kind.exists(next) && env.strobe.plan_kind[next] == STROBE_LATE) begin
      shift = env.strobe.plan_shift[next];
      place_slots(frame.next_plan, next, frame.expected_end(), 0,
                  int'(shift / (frame.next_plan.l_ts * BMCD_UNIT_CYCLES)));
    end
  endfunction

  // Write and commit a new plan at a random point, unless one is still pending
  task rewrite_plan(bmcd_frame frame);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    longint latest;
    longint target;
    if (env.schedule.busy()) return;
    plan = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 100, 0, 1, 0);
    write_shadow(plan);

    // Commit in the frame the write started in, or in the next loop pass
    if (env.schedule.current != frame) return;
    latest = frame.cutoff() - 64 * n_ts - CHECK_SLACK - 100;
    target = env.vif.cycle + 4;
    if (latest > target + 10) target += $urandom % int'(latest - target);
    env.wait_until(target);
    env.commit(plan, result);
  endtask

  virtual task body();
    bmcd_plan_bank first;
    bmcd_frame frame;
    bit [31:0] data;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    $display("INFO N_TS %0d L_TS %0d, %0d frames", n_ts, l_ts, frames);
    first = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 100, 0, 0, 0);
    start_traffic(first);

    // One fault drawn per frame, the last frames on time
    for (int f = 0; f < frames; f++) begin
      frame = env.schedule.current;
      draw_fault(frame, f >= frames - 3);
      rewrite_plan(frame);
      if (env.schedule.current == frame && env.vif.cycle + 1 < frame.cutoff() + 2) env.settle_cutoff();
      if (env.schedule.current == frame) after_cutoff(frame);
      while (env.schedule.current == frame) @(posedge env.vif.clk);
      $display("INFO %s at edge %0d", env.schedule.current.describe(), env.vif.cycle + 1);
    end
    while (env.schedule.busy()) next_frame();
    next_frame();
    $display("MEASURE strobes_drawn on_time %0d missing %0d early %0d late %0d",
             drawn[STROBE_ON_TIME], drawn[STROBE_MISSING], drawn[STROBE_EARLY], drawn[STROBE_LATE]);

    // Counters and interrupts of the faults
    env.check_counters();
    env.apb.read(REG_INT_STATUS, data);
    if ((env.schedule.missing > 0) != data[INT_STROBE_MISSING] ||
        (env.schedule.early > 0) != data[INT_STROBE_EARLY] ||
        (env.schedule.late > 0) != data[INT_STROBE_LATE])
      fail($sformatf("INT_STATUS %08h with %0d missing, %0d early, %0d late strobes", data,
                     env.schedule.missing, env.schedule.early, env.schedule.late));
    score(env.schedule.current.start);
    check_soft_counters(0);
  endtask
endclass

// The longest frame with every entry planned, cut in its first time slot, decoder ready
class bmcd_test_relock_long extends bmcd_relock_test;
  function new(bmcd_env env);
    super.new(env, "relock_long");
  endfunction

  virtual task body();
    bmcd_plan_bank warm;
    bmcd_plan_bank long_plan;
    bmcd_frame frame;
    bmcd_frame next;
    longint cut_edge;
    longint horizon;
    bit passed;
    int erasures_before;
    int erasures_after;
    longint run_end;
    int joined;
    int erased;
    int model_erased;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Short empty frames while the long plan is written
    warm = env.generator.valid_plan(env.schedule.active, 1, 19, 0, 0, 0, 0);
    start_traffic(warm);
    long_plan = env.generator.valid_plan(env.schedule.active, PLAN_TIME_SLOTS, 19, 100, 0, 0, 0);
    $display("INFO %s", long_plan.describe());
    write_shadow(long_plan);
    commit_plan(long_plan, passed);
    if (!passed) $fatal(1, "%s: long plan rejected by the model", name);
    while (env.schedule.busy()) next_frame();
    frame = env.schedule.current;
    if (frame.plan != long_plan) $fatal(1, "%s: long plan not active", name);

    // Cut after time slot 1 was issued, so the run erases time slots 2 to 31, the new time
    // slot 0 and the new time slots whose issue points fall inside the run
    cut_edge = frame.start + (ISSUE_OFFSET + 1) * BMCD_UNIT_CYCLES + 80;
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, erasures_before);
    clear_beam_from(cut_edge);
    place_slots(long_plan, frame.number + 1, cut_edge, 1, 6);
    env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.expected_end() - cut_edge));
    $display("INFO frame %0d cut at edge %0d", frame.number, cut_edge);
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    next = env.schedule.current;

    // Score up to the first time slot after the run, once the run has ended
    model_erased = env.chain.run_erasures;
    judge.erasure_run(judge.index_of(next), run_end, joined, erased);
    $display("INFO run expected to end at edge %0d, swallowing time slots 1 to %0d", run_end, joined);
    env.wait_until(next.slot_start(joined + 2));
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, erasures_after);
    $display("MEASURE relock_erasures %0d expected %0d", erasures_after - erasures_before, erased);
    if (erasures_after - erasures_before != erased)
      fail($sformatf("%0d erasure descriptors, expected %0d", erasures_after - erasures_before,
                     erased));
    horizon = next.slot_start(joined + 1);
    env.check_counters();
    score(horizon);
    $display("MEASURE model_run_erasures %0d expected %0d", env.chain.run_erasures - model_erased,
             erased);
    if (env.chain.run_erasures - model_erased != erased)
      fail($sformatf("the model's run erased %0d entries, the description gives %0d",
                     env.chain.run_erasures - model_erased, erased));
    check_soft_counters(0);
  endtask
endclass

// One burst per slot in the last time slot, then silence, with and without a re-lock
class bmcd_test_silence extends bmcd_relock_test;
  int rounds;
  int n_ts;
  int l_ts;
  longint worst[3];

  function new(bmcd_env env);
    super.new(env, "silence");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    n_ts = 2;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 24;
    foreach (worst[i]) worst[i] = -1000000;
  endfunction

  // Every slot gets a burst in the last time slot, short ones often. Odd slots also get a
  // full-length burst just before it, which still waits for its lag symbols when a re-lock
  // soon after the time-slot start closes the slot
  function bmcd_plan_bank lone_plan();
    bmcd_plan_bank plan;
    int rate;
    int length;
    plan = new(n_ts, l_ts);
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      rate = $urandom % 3;
      length = ($urandom % 2) ? 2 + $urandom % 12 : env.generator.random_length(plan, rate, 0);
      plan.entry[n_ts-1][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, $urandom % 2, length,
                                               $urandom % 4096);
      if (s % 2)
        plan.entry[n_ts-2][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, $urandom % 2,
                                                 env.generator.random_length(plan, rate, 1),
                                                 $urandom % 4096);
    end
    return env.generator.finish(plan, "lone");
  endfunction

  // Latest edge for the record. Without a re-lock the lag decisions follow the last on-time
  // sample. A re-lock that comes first adds the flush, the 17-unit silence count and one token
  // per slot of a lane. Both allow 8 units for the pipeline and the record queue.
  function longint deadline(bmcd_expect item);
    bmcd_frame other;
    longint last_cycle;
    longint normal;
    int index;
    int rate;
    rate = bmcd_entry::rate(item.entry);
    last_cycle = bmcd_relock_judge::tick_cycle(item.frame,
        longint'(item.time_slot) * item.frame.plan.slot_ticks() +
        longint'(bmcd_entry::length(item.entry) - 1) * bmcd_entry::symbol_ticks(rate) +
        bmcd_plan_checker::chain_delay(rate));
    normal = last_cycle + BMCD_TICK_CYCLES * longint'(env.chain.decision_lag()) *
        bmcd_entry::symbol_ticks(rate) + 8 * BMCD_UNIT_CYCLES;
    index = judge.index_of(item.frame);
    for (int i = index + 1; i < env.schedule.frames.size(); i++) begin
      other = env.schedule.frames[i];
      if (!other.relock) continue;
      if (other.start < normal)
        return other.start + (2 + 17 + 8) * BMCD_UNIT_CYCLES + (BMCD_SLOTS / 2) * 64;
      break;
    end
    return normal;
  endfunction

  // Every record against its deadline
  function void check_delays(longint horizon);
    bmcd_expect item;
    bmcd_cause_rule_e verdict;
    longint late;
    foreach (env.scoreboard.expects[k]) begin
      item = env.scoreboard.expects[k];
      if (item.record == null || !bmcd_relock_judge::counted(item, horizon)) continue;
      verdict = judge.rule(item);
      late = item.record.last_edge - deadline(item);
      if (late > worst[verdict]) worst[verdict] = late;
      if (late > 0)
        fail($sformatf("record left %0d cycles after its deadline: %s", late,
                       item.record.describe()));
    end
    $display("MEASURE latest_against_deadline clean %0d relock %0d model %0d", worst[RULE_CLEAN],
             worst[RULE_RELOCK], worst[RULE_MODEL]);
  endfunction

  virtual task body();
    bmcd_plan_bank empty;
    bmcd_plan_bank lone;
    bmcd_frame frame;
    longint cut_edge;
    bit passed;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    empty = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 0, 0, 0, 0);
    start_traffic(empty);

    for (int r = 0; r < rounds; r++) begin
      // Lone bursts for one frame
      lone = lone_plan();
      write_shadow(lone);
      commit_plan(lone, passed);
      if (!passed) $fatal(1, "%s: lone plan rejected by the model", name);
      while (env.schedule.busy()) next_frame();
      frame = env.schedule.current;

      // Silence from the next frame, which a re-lock after the cutoff may start early
      write_shadow(empty);
      commit_plan(empty, passed);
      if (r > 0) begin
        cut_edge = frame.slot_start(n_ts - 1) + (ISSUE_OFFSET + 1) * BMCD_UNIT_CYCLES + $urandom % 5000;
        env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.expected_end() - cut_edge));
        $display("INFO round %0d, re-lock at edge %0d", r, cut_edge);
      end else $display("INFO round %0d, no re-lock", r);
      next_frame();
    end
    next_frame();
    env.check_counters();
    score(env.schedule.current.start);
    check_delays(env.schedule.current.start);
    check_soft_counters(0);
  endtask
endclass
