// Force between a switch and its marker

localparam int MARKER_N_TS = 4;
localparam int MARKER_L_TS = 19;
localparam int MARKER_TIME_SLOT = 2;
// Data, synchronization and acquisition slots of the two probe groups, all in force word 2
localparam int MARKER_GROUP_A = 25;
localparam int MARKER_GROUP_B = 19;
// Access edge of the force write of the first frame, counted from its start
localparam int MARKER_FIRST_EDGE = 12015;
// Unit whose block the force leaves out first when it is cleared, past every probe interval
localparam int MARKER_CLEAR_UNIT = 72;

// Probe bursts forced off after their switch and before or at their marker, one group per frame
// while the other group runs free
class bmcd_test_force_marker extends bmcd_interface_test;
  bmcd_frame frames[$];
  int groups[$];

  function new(bmcd_env env);
    super.new(env, "force_marker");
  endfunction

  // Write one force word on an edge, noted for the model
  task force_word(int word, bit [31:0] value, longint access_edge, string what);
    bmcd_apb_result result;
    write_ending_at(((word < 2) ? REG_SLOT_FORCE_ON : REG_SLOT_FORCE_OFF) + 4 * (word % 2), value,
                    access_edge, what, result);
    env.forced_words[word] = value;
    env.forced_any = 1;
    env.chain.set_force(word, value, result.access_cycle);
    $display("INFO %s: force word %0d = %08h at edge %0d", what, word, value, result.access_cycle);
  endtask

  // Data burst short enough for the build A header at this time slot length
  static function int data_length();
    return BUILD_A ? 16 : 38;
  endfunction

  function bmcd_plan_bank marker_plan();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int first_slots[2] = '{MARKER_GROUP_A, MARKER_GROUP_B};
    plan = new(MARKER_N_TS, MARKER_L_TS);
    foreach (first_slots[g]) begin
      plan.entry[MARKER_TIME_SLOT][first_slots[g]] = bmcd_entry::pack(
          BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, data_length(), 100 + g);
      plan.entry[MARKER_TIME_SLOT][first_slots[g]+1] = bmcd_entry::pack(
          BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 38, bmcd_monitor_plans::first_terminal + g);
      plan.entry[MARKER_TIME_SLOT][first_slots[g]+2] = bmcd_entry::pack(
          BMCD_TYPE_ACQ, 0, BMCD_MOD_QPSK, plan.capacity(0),
          bmcd_monitor_plans::first_terminal + 2 + g);
    end
    plan = env.generator.finish(plan, "marker probes");
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: probe plan rejected by the model", name);
    return plan;
  endfunction

  // Units of a rate code 0 probe's switch tick Q and marker tick R for its marker lead
  static function void probe_units(bmcd_plan_bank plan, int lead_symbols, output int switch_unit,
                                   output int marker_unit);
    int start;
    int lead;
    start = MARKER_TIME_SLOT * plan.slot_ticks();
    lead = lead_symbols * bmcd_entry::symbol_ticks(0);
    switch_unit = (start - (lead + bmcd_plan_checker::chain_delay(0) - 24)) / BMCD_UNIT_TICKS;
    marker_unit = (start + bmcd_plan_checker::chain_delay(0) - lead) / BMCD_UNIT_TICKS;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    int switch_unit;
    int marker_unit;
    int monitor_switch_unit;
    int monitor_marker_unit;
    int first_blocks[4];
    bit [31:0] bits;
    longint write_edge;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = marker_plan();
    probe_units(plan, BUILD_A ? 4 : 8, switch_unit, marker_unit);
    probe_units(plan, 8, monitor_switch_unit, monitor_marker_unit);
    $display("INFO data probe switches in unit %0d and opens in unit %0d", switch_unit,
             marker_unit);
    $display("INFO monitor probes switch in unit %0d and open in unit %0d", monitor_switch_unit,
             monitor_marker_unit);

    // Leave out blocks from the edge that the first frame names, from the two blocks after the
    // data probe's switch, and from the monitor probes' marker block
    first_blocks = '{-1, switch_unit + 1, switch_unit + 2, monitor_marker_unit};
    start_traffic(plan);

    foreach (first_blocks[f]) begin
      frame = env.schedule.current;
      frames.push_back(frame);
      groups.push_back((f % 2 == 0) ? MARKER_GROUP_A : MARKER_GROUP_B);
      bits = 32'h7 << groups[f];
      write_edge = (first_blocks[f] < 0) ? frame.start + MARKER_FIRST_EDGE :
          unit_start(frame, first_blocks[f]) + FORCE_PHASE;
      force_word(2, bits, write_edge, $sformatf("frame %0d probes off", frame.number));
      force_word(2, 0, unit_start(frame, MARKER_CLEAR_UNIT) + FORCE_PHASE,
                 $sformatf("frame %0d probes on", frame.number));
      next_frame();
    end
    next_frame();
    frame = env.schedule.current;
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(frame.start, 1);
    $display("MEASURE model_erase_blocks %0d", env.chain.post.erased_owed);
    if (env.chain.post.erased_owed == 0) fail("the model erased no burst in an erase block");
    check_probes();
  endtask

  // One erasure record for every forced data probe, one missed outcome for every forced monitor
  // probe, and the free group recorded and measured as usual
  function void check_probes();
    bmcd_record record;
    int free_group;
    foreach (frames[f]) begin
      record = record_of(frames[f], MARKER_TIME_SLOT, groups[f]);
      if (record != null) begin
        $display("INFO forced data probe of frame %0d: cause %0d, %0d beats", frames[f].number,
                 record.cause, record.beats.size());
        if (record.cause != BMCD_CAUSE_PLAN_ERROR && record.cause != BMCD_CAUSE_RELOCK)
          fail($sformatf("forced data probe of frame %0d has cause %0d", frames[f].number,
                         record.cause));
        if (record.beats.size() != 2 || record.llr_count != 0)
          fail($sformatf("forced data probe of frame %0d is not header-only", frames[f].number));
      end
      for (int k = 1; k <= 2; k++) expect_missed(frames[f], groups[f] + k);
      free_group = (groups[f] == MARKER_GROUP_A) ? MARKER_GROUP_B : MARKER_GROUP_A;
      expect_clean(frames[f], MARKER_TIME_SLOT, free_group, "free data probe");
    end
  endfunction

  // The model's single outcome of a monitor probe is a miss, which the report scoreboard holds
  // the block to
  function void expect_missed(bmcd_frame frame, int s);
    string key;
    key = $sformatf("%0d:%0d/%0d/%0d", frame.epoch, frame.number % 256, MARKER_TIME_SLOT, s);
    if (!env.monitor_path.outcome_count.exists(key) || env.monitor_path.outcome_count[key] != 1) begin
      fail($sformatf("forced monitor probe %s has no single outcome", key));
      return;
    end
    foreach (env.monitor_path.outcomes[i])
      if (env.monitor_path.outcomes[i].epoch == frame.epoch &&
          env.monitor_path.outcomes[i].meas.frame == frame.number % 256 &&
          env.monitor_path.outcomes[i].meas.time_slot == MARKER_TIME_SLOT &&
          env.monitor_path.outcomes[i].meas.slot == s) begin
        $display("INFO forced monitor probe %s: cause %0d", key,
                 env.monitor_path.outcomes[i].meas.cause);
        if (env.monitor_path.outcomes[i].meas.cause == BMCD_CAUSE_NONE)
          fail($sformatf("forced monitor probe %s measured", key));
      end
  endfunction
endclass
