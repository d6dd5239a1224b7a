// Re-lock aborts against waiting silence tokens

// Every slot stops while its burst is still open, and a re-lock about 16 units later sends the
// aborts of the flush while the silence tokens of the lane wait their turn
class bmcd_test_silence_abort extends bmcd_relock_test;
  int rounds;
  int length;
  int l_ts;
  // First unit of the burst frame whose blocks the lanes no longer process
  int quiet_unit;
  bmcd_frame burst_frames[$];

  function new(bmcd_env env);
    super.new(env, "silence_abort");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;

    // Stop build S after symbol len + 4, so the burst waits for its lag symbols only, and build A
    // after pair len + 61, which ends the span before the last data symbol of a burst 4 symbols
    // early is interpolated. Symbol k of a slot at rate code 2 reaches post in unit k + 12.
    length = BUILD_A ? 8 : 24;
    quiet_unit = (BUILD_A ? length + 61 : length + 4) + 1 + BMCD_CHAIN_DELAY_1024 / BMCD_UNIT_TICKS;
    l_ts = quiet_unit + 12;
  endfunction

  // One burst at rate code 2 in time slot 0 of every slot, nothing in time slot 1
  function bmcd_plan_bank burst_plan();
    bmcd_plan_bank plan;
    plan = new(2, l_ts);
    for (int s = 0; s < BMCD_SLOTS; s++)
      plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 2, $urandom % 2, length,
                                          $urandom % 4096);
    return env.generator.finish(plan, "abort");
  endfunction

  // Re-lock edge from the unit in which the first tokens fall due. The aborts reach the lanes
  // about 155 cycles after the pulse, so an offset of -250 cycles makes the tokens due at the
  // pulse itself, and later offsets let more of them enter before their aborts.
  function longint cut_edge(bmcd_frame frame, int round);
    int offsets[4] = '{-250, 200, 700, 1300};
    return frame.start + longint'(quiet_unit + 16) * BMCD_UNIT_CYCLES + offsets[round%4] +
        int'($urandom % 64);
  endfunction

  task round(int r, bmcd_plan_bank empty);
    bmcd_plan_bank plan;
    bmcd_frame frame;
    longint cut;
    bit passed;

    // Bursts for one frame
    plan = burst_plan();
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) $fatal(1, "%s: burst plan rejected by the model", name);
    while (env.schedule.busy()) next_frame();
    frame = env.schedule.current;
    if (frame.plan.generation != plan.generation)
      $fatal(1, "%s: frame %0d runs plan %0d, not %0d", name, frame.number, frame.plan.generation,
             plan.generation);
    burst_frames.push_back(frame);

    // Silence from the next frame, which the re-lock starts early
    write_shadow(empty);
    commit_plan(empty, passed);
    cut = cut_edge(frame, r);
    env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.expected_end() - cut));
    $display("INFO round %0d, slots off from unit %0d, re-lock at edge %0d", r, quiet_unit, cut);

    // Stop every slot, then release them once the flush blocks have passed
    env.wait_until(frame.start + longint'(quiet_unit) * BMCD_UNIT_CYCLES + FORCE_PHASE);
    env.force_slots('0, '1);
    next_frame();
    env.wait_until(env.schedule.current.start + 3 * BMCD_UNIT_CYCLES + FORCE_PHASE);
    env.force_slots('0, '0);
    next_frame();
  endtask

  function bit stopped(bmcd_frame frame);
    foreach (burst_frames[i]) if (burst_frames[i] == frame) return 1;
    return 0;
  endfunction

  // Records of the stopped bursts by cause, every record compared with the model
  task score_rounds(longint horizon);
    bmcd_expect item;
    int closed;
    int erased;
    int other;
    int uncompared;
    int dropped;
    env.finish(horizon, 1);
    closed = 0;
    erased = 0;
    other = 0;
    uncompared = 0;
    foreach (env.scoreboard.expects[k]) begin
      item = env.scoreboard.expects[k];
      if (item.record != null && !item.compared) begin
        uncompared++;
        fail($sformatf("record of burst %s not compared with the model", k));
      end
      if (item.time_slot != 0 || !stopped(item.frame)) continue;
      if (item.record == null) fail($sformatf("no record for burst %s", k));
      else if (item.record.cause == BMCD_CAUSE_NONE) closed++;
      else if (item.record.cause == BMCD_CAUSE_RELOCK) erased++;
      else other++;
    end
    dropped = BUILD_A ? env.chain.pre.timing.tokens_dropped() :
        env.chain.vv.timing.tokens_dropped();
    $display("MEASURE silence_abort_records %0d compared %0d uncompared %0d undecided %0d",
             env.scoreboard.records, env.scoreboard.compared, uncompared,
             env.scoreboard.overflow_undecided);
    $display("MEASURE stopped_bursts full_record %0d relock_erasure %0d other %0d tokens_dropped %0d",
             closed, erased, other, dropped);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    if (env.scoreboard.overflow_undecided != 0)
      fail($sformatf("%0d records open to overflow with the decoder ready",
                     env.scoreboard.overflow_undecided));
    if (dropped == 0) fail("no silence token was dropped, so no abort met a waiting token");
    if (other != 0)
      fail($sformatf("%0d stopped bursts ended with a cause other than relock", other));

    // Build S closes a burst by its token and erases it by an abort that comes first, build A
    // erases it either way
    if (BUILD_A && closed != 0) fail($sformatf("%0d stopped bursts closed in build A", closed));
    if (!BUILD_A && (closed == 0 || erased == 0))
      fail($sformatf("both outcomes wanted, %0d closed by a token and %0d aborted", closed,
                     erased));
  endtask

  virtual task body();
    bmcd_plan_bank empty;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    empty = env.generator.valid_plan(env.schedule.active, 2, l_ts, 0, 0, 0, 0);
    start_traffic(empty);
    for (int r = 0; r < rounds; r++) round(r, empty);
    next_frame();
    env.check_counters();
    score_rounds(env.schedule.current.start);
    check_soft_counters(0);
  endtask
endclass
