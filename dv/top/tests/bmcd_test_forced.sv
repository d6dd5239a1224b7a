// Forced-off slot tests

// Cycle within a time-base unit at which a test writes the force registers. Every unit reaches
// the lanes 117 cycles into the following unit, so a write here never meets an arrival.
localparam int FORCE_PHASE = 250;

// Outcomes of bursts whose pending descriptor never switched
class bmcd_forced_rules;
  // What is wrong with the record of such a data burst, or an empty string
  static function string erased_fault(bmcd_expect item);
    bmcd_record record;
    if (item.count != 1) return $sformatf("%0d records", item.count);
    record = item.record;
    if (record.cause != BMCD_CAUSE_PLAN_ERROR) return $sformatf("cause %0d", record.cause);
    if (record.beats.size() != 2 || record.llr_count != 0 || record.esn0 != 0 || record.marked != 0)
      return "not header-only with Es/N0 code and mark count 0";
    if ((record.flags & (1 << BMCD_FLAG_ERASE)) == 0 ||
        (record.flags & ((1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_PLAN_ERROR))) != 0)
      return $sformatf("flags %h, ERASE without RELOCK and PLAN_ERROR wanted", record.flags);
    if (!item.compared) return "not compared with the model";
    return "";
  endfunction

  static function int floor_units(int ticks);
    return (ticks >= 0) ? ticks / BMCD_UNIT_TICKS :
        -((-ticks + BMCD_UNIT_TICKS - 1) / BMCD_UNIT_TICKS);
  endfunction

  // Enabled units of a slot's bursts in time slots 1 on: the first one counted from its frame
  // start and the last one counted from the next frame start. Returns 0 for a slot without them.
  static function bit busy_units(bmcd_plan_bank plan, int s, output int first_unit,
                                 output int last_unit);
    int lead;
    int reach;
    int tick;
    bit found;
    found = 0;
    first_unit = 0;
    last_unit = 0;
    for (int t = 1; t < plan.n_ts; t++) begin
      if (bmcd_entry::kind(plan.entry[t][s]) == BMCD_TYPE_EMPTY) continue;
      bmcd_chain::enable_ticks(plan.entry[t][s], lead, reach);
      tick = t * plan.slot_ticks();
      if (!found || floor_units(tick - lead) < first_unit)
        first_unit = floor_units(tick - lead);
      if (!found || floor_units(tick + reach - plan.frame_ticks()) > last_unit)
        last_unit = floor_units(tick + reach - plan.frame_ticks());
      found = 1;
    end
    return found;
  endfunction

  // Whether a slot with time slot 0 empty is idle from the unit before unit j of a frame to the
  // unit after it, so that a force change in unit j cuts no burst and meets no switch
  static function bit idle_at(bmcd_plan_bank plan, int s, int unit);
    int first_unit;
    int last_unit;
    if (!busy_units(plan, s, first_unit, last_unit)) return 0;
    return last_unit <= unit - 2 && first_unit >= unit + 1;
  endfunction

  static function bit has_monitor(bmcd_plan_bank plan, int s);
    for (int t = 1; t < plan.n_ts; t++) if (bmcd_entry::monitor(plan.entry[t][s])) return 1;
    return 0;
  endfunction
endclass

// Several slots forced off for whole frames in full traffic, monitor bursts among them, then
// enabled again
class bmcd_test_forced_off extends bmcd_test;
  int n_ts;
  int l_ts;
  int monitors;
  int per_lane;
  int frames_forced;
  bit [BMCD_SLOTS-1:0] forced;
  // Unit of time slot 0 in which the force registers change
  int unit;

  function new(bmcd_env env);
    super.new(env, "forced_off");
    if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = 4;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = slot_units(24);
    if (!$value$plusargs("forced_per_lane=%d", per_lane)) per_lane = 4;
    if (!$value$plusargs("forced_frames=%d", frames_forced)) frames_forced = 2;
    monitors = bmcd_monitor_plans::wanted();
    forced = '0;
    unit = -1;
  endfunction

  // Unit of time slot 0 at which most slots are idle, monitor slots counted twice
  function int best_unit(bmcd_plan_bank plan);
    int score;
    int best_score;
    int best;
    best = -1;
    best_score = 0;
    for (int j = 2; j < plan.l_ts - 1; j++) begin
      score = 0;
      for (int s = 0; s < BMCD_SLOTS; s++)
        if (bmcd_forced_rules::idle_at(plan, s, j))
          score += bmcd_forced_rules::has_monitor(plan, s) ? 2 : 1;
      if (score > best_score) begin
        best_score = score;
        best = j;
      end
    end
    return best;
  endfunction

  // Monitor bursts of the forced slots, by kind
  function int forced_kind(bmcd_plan_bank plan, int kind);
    int count;
    count = 0;
    for (int s = 0; s < BMCD_SLOTS; s++)
      for (int t = 1; t < plan.n_ts; t++)
        if (forced[s] && bmcd_entry::kind(plan.entry[t][s]) == kind) count++;
    return count;
  endfunction

  // Turn data bursts of forced slots into a missing monitor kind while the checker passes
  function void add_forced_monitor(bmcd_plan_bank plan, int kind);
    bmcd_check_result result;
    bit [31:0] saved;
    int rate;
    for (int s = 0; s < BMCD_SLOTS; s++)
      for (int t = 1; t < plan.n_ts; t++) begin
        if (!forced[s] || bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_DATA) continue;
        saved = plan.entry[t][s];
        rate = bmcd_entry::rate(saved);
        plan.entry[t][s] = bmcd_entry::pack(kind, rate, BMCD_MOD_QPSK,
                                            bmcd_monitor_plans::length_for(plan, rate),
                                            bmcd_monitor_plans::first_terminal +
                                                $urandom % bmcd_monitor_plans::terminals);
        result = bmcd_plan_checker::check(plan, env.schedule.active);
        if (result.passed() && !result.doubtful && bmcd_forced_rules::idle_at(plan, s, unit))
          return;
        plan.entry[t][s] = saved;
      end
  endfunction

  // Slots to force, monitor slots first, up to per_lane in each lane, with time slot 0 emptied
  function void choose_slots(bmcd_plan_bank plan);
    bmcd_check_result result;
    int order[$];
    int taken[2];
    unit = best_unit(plan);
    if (unit < 0) $fatal(1, "%s: no unit of time slot 0 leaves a slot idle", name);
    for (int s = 0; s < BMCD_SLOTS; s++) order.push_back(s);
    order.shuffle();
    taken = '{0, 0};
    for (int pass = 0; pass < 2; pass++)
      foreach (order[i]) begin
        if (forced[order[i]] || taken[order[i]/32] >= per_lane) continue;
        if (!bmcd_forced_rules::idle_at(plan, order[i], unit)) continue;
        if (pass == 0 && !bmcd_forced_rules::has_monitor(plan, order[i])) continue;
        forced[order[i]] = 1'b1;
        taken[order[i]/32]++;
      end
    for (int s = 0; s < BMCD_SLOTS; s++) if (forced[s]) plan.entry[0][s] = '0;
    if (monitors > 0 && forced_kind(plan, BMCD_TYPE_SYNC) == 0)
      add_forced_monitor(plan, BMCD_TYPE_SYNC);
    if (monitors > 0 && forced_kind(plan, BMCD_TYPE_ACQ) == 0)
      add_forced_monitor(plan, BMCD_TYPE_ACQ);
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    $display("INFO forced slots %016h (lane 0 %0d, lane 1 %0d), force changes in unit %0d", forced,
             taken[0], taken[1], unit);
    $display("INFO forced monitor bursts per frame: %0d synchronization, %0d acquisition",
             forced_kind(plan, BMCD_TYPE_SYNC), forced_kind(plan, BMCD_TYPE_ACQ));
  endfunction

  // Force registers read back, and no forced slot in SLOT_ENABLE
  task check_registers(bit [BMCD_SLOTS-1:0] off);
    bit [31:0] data;
    for (int half = 0; half < 2; half++) begin
      env.apb.read_expect(REG_SLOT_FORCE_OFF + 4 * half, off[32*half+:32], '1, "SLOT_FORCE_OFF");
      env.apb.read(REG_SLOT_ENABLE + 4 * half, data);
      if ((data & off[32*half+:32]) != 0)
        fail($sformatf("SLOT_ENABLE half %0d reads %08h with slots %08h forced off", half, data,
                       off[32*half+:32]));
    end
  endtask

  // Model outcomes of one monitor burst
  function void monitor_outcomes(bmcd_frame frame, int t, int s, ref int causes[$]);
    bmcd_mon_meas meas;
    causes.delete();
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch == frame.epoch && meas.frame == frame.tag_frame() &&
          meas.time_slot == t && meas.slot == s)
        causes.push_back(meas.cause);
    end
  endfunction

  // Every burst of a forced slot: one erasure while forced, its normal outcome otherwise
  function void judge(int first_forced, int last_forced, int last_frame, output int erased_data);
    bmcd_frame frame;
    bmcd_expect item;
    bit [31:0] e;
    string key;
    string fault;
    int causes[$];
    int kind;
    bit off;
    int erased_monitors;
    int normal;
    int replaced;
    int expired;
    int acquisition_cause;
    erased_data = 0;
    erased_monitors = 0;
    normal = 0;
    replaced = 0;
    expired = 0;
    foreach (env.schedule.frames[f]) begin
      frame = env.schedule.frames[f];
      if (frame.epoch != env.schedule.epoch || frame.number < 1 || frame.number > last_frame)
        continue;
      off = frame.number >= first_forced && frame.number <= last_forced;
      for (int s = 0; s < BMCD_SLOTS; s++)
        for (int t = 0; t < frame.plan.n_ts; t++) begin
          e = frame.plan.entry[t][s];
          kind = bmcd_entry::kind(e);
          if (!forced[s] || kind == BMCD_TYPE_EMPTY) continue;
          key = bmcd_scoreboard::key_of(frame.epoch, frame.number, t, s);

          // Replaced by the next time slot's descriptor, or expired at its start
          if (off) begin
            if (t + 1 < frame.plan.n_ts &&
                bmcd_entry::kind(frame.plan.entry[t+1][s]) != BMCD_TYPE_EMPTY)
              replaced++;
            else expired++;
          end
          if (kind == BMCD_TYPE_DATA) begin
            item = env.scoreboard.expects[key];
            if (off) begin
              fault = bmcd_forced_rules::erased_fault(item);
              if (fault != "") fail($sformatf("forced-off burst %s: %s", key, fault));
              erased_data++;
            end else begin
              if (item.count != 1 || item.record == null || item.record.cause != BMCD_CAUSE_NONE ||
                  !item.compared)
                fail($sformatf("burst %s outside the force has no clean compared record", key));
              normal++;
            end
            continue;
          end

          // Monitor bursts: the model's outcome, and the block's acquisition record
          monitor_outcomes(frame, t, s, causes);
          if (causes.size() != 1) begin
            fail($sformatf("monitor burst %s has %0d model outcomes", key, causes.size()));
            continue;
          end
          if (off && causes[0] != BMCD_CAUSE_PLAN_ERROR)
            fail($sformatf("forced-off monitor burst %s: model cause %0d", key, causes[0]));
          if (!off && causes[0] != BMCD_CAUSE_NONE)
            fail($sformatf("monitor burst %s outside the force: model cause %0d", key, causes[0]));
          if (kind == BMCD_TYPE_ACQ) begin
            key = $sformatf("acquisition %0d:%0d/%0d/%0d", frame.epoch, frame.tag_frame(), t, s);
            if (!env.report_scoreboard.received.exists(key)) begin
              fail($sformatf("no %s", key));
              continue;
            end
            acquisition_cause = int'(env.report_scoreboard.received[key].beats[0][24:22]);
            if ((acquisition_cause == BMCD_CAUSE_PLAN_ERROR) != off)
              fail($sformatf("%s has cause %0d", key, acquisition_cause));
          end
          if (off) erased_monitors++;
          else normal++;
        end
    end
    $display("MEASURE forced_erased data %0d monitor %0d replaced %0d expired %0d normal %0d",
             erased_data, erased_monitors, replaced, expired, normal);
    $display("MEASURE model_replaced %0d model_expired %0d", env.chain.post.replaced,
             env.chain.post.expired);
    if (erased_data == 0 || (erased_monitors == 0 && monitors > 0) || normal == 0)
      fail("the run erased or resumed no burst of some kind");
    if (env.chain.post.replaced != replaced || env.chain.post.expired != expired)
      fail($sformatf("model replaced %0d and expired %0d descriptors, the plan gives %0d and %0d",
                     env.chain.post.replaced, env.chain.post.expired, replaced, expired));
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    longint horizon;
    int first_forced;
    int last_forced;
    int last_frame;
    int erased_data;
    int value;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 100, 0, 0, 0);
    if (monitors > 0)
      $display("INFO %0d monitor bursts mixed in",
               bmcd_monitor_plans::mix(plan, env.schedule.active, monitors));
    choose_slots(plan);
    $display("INFO %s", plan.describe());
    start_traffic(plan);
    next_frame();

    // Force off in time slot 0, clear of every burst of the forced slots
    frame = env.schedule.current;
    first_forced = frame.number;
    env.wait_until(frame.start + longint'(unit) * BMCD_UNIT_CYCLES + FORCE_PHASE);
    env.force_slots('0, forced);
    check_registers(forced);
    repeat (frames_forced) next_frame();

    // Enable them again at the same point of a later frame
    frame = env.schedule.current;
    last_forced = frame.number - 1;
    env.wait_until(frame.start + longint'(unit) * BMCD_UNIT_CYCLES + FORCE_PHASE);
    env.force_slots('0, '0);
    check_registers('0);
    repeat (2) next_frame();
    horizon = env.schedule.current.start;
    last_frame = env.schedule.current.number - 1;
    env.check_counters();
    env.finish(horizon, 1);

    judge(first_forced, last_forced, last_frame, erased_data);
    env.regs.read_counter(REG_SOFT_PLAN_ERROR, value);
    env.compare("SOFT_PLAN_ERROR", value, erased_data);
    if (env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR] != erased_data)
      fail($sformatf("%0d plan-error records, %0d forced-off data bursts",
                     env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR], erased_data));
    if (env.scoreboard.erasures[BMCD_CAUSE_RELOCK] != 0)
      fail($sformatf("%0d relock records, no burst was cut",
                     env.scoreboard.erasures[BMCD_CAUSE_RELOCK]));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass
