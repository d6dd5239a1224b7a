// Post unit bench environment

class bmcd_post_env;
  localparam int DRAIN_CYCLES = 1500;
  localparam int ERASURE_QUEUE_DEPTH = 33;

  virtual bmcd_post_tb_if vif;
  bmcd_post_config cfg;
  bmcd_post_random rng;
  bmcd_post_generator gen;
  bmcd_post_stream_driver stream;
  bmcd_post_desc_driver descriptors;
  bmcd_post_lookup lookup;
  bmcd_post_scoreboard scoreboard;
  bmcd_post_monitor monitor;
  bmcd_post_model model;
  bmcd_post_beat lane_beats[2][$];
  longint cycle;
  bit reset_low_last;
  int units_done;
  int restarts;
  // Cycle in which each unit of the stream reaches the lanes
  longint arrivals[longint];

  function new(virtual bmcd_post_tb_if vif, int marker_lead_data, int header_symbols);
    this.vif = vif;
    cfg = new(marker_lead_data, header_symbols);
    rng = new(cfg.seed);
    gen = new(cfg, rng);
    stream = new(vif, cfg, rng, gen);
    descriptors = new(vif, cfg, rng, gen);
    lookup = new(vif, cfg, rng);
    scoreboard = new(gen);
    monitor = new(vif, scoreboard);
    monitor.inject = cfg.inject;
    model = new(cfg.frame_ticks(), marker_lead_data, header_symbols);
    model.exact_erasures = 1;
    lookup.load(model);
    cycle = 0;
    reset_low_last = 1;
    units_done = 0;
    restarts = 0;
  endfunction

  function void start_traffic();
    gen.plan(rng.below(256), rng.below(cfg.n_ts));
    scoreboard.new_plan();
    model.reset();
    stream.start();
    descriptors.clear();
    lookup.clear();
  endfunction

  // Inputs during reset are noise with random valid bits, and must be ignored
  function void drive_reset_cycle();
    vif.rst_n = 1'b0;
    stream.drive_idle();
    vif.s_valid = 1'(rng.next());
    vif.s_first = 1'(rng.next());
    vif.desc_valid = 1'(rng.next());
    vif.desc = {rng.next(), rng.next()};
    vif.slot_enable = rng.next();
    vif.term_freq = 16'(rng.next());
    vif.term_error = 1'(rng.next());
    vif.phase_word = 16'(rng.next());
  endfunction

  function void hand_over(bmcd_post_unit unit);
    int frame_units;

    // The unit reaches the lanes two cycles after the first pair of the next one
    unit.arrival = cycle + 2;
    arrivals[stream.started_unit-1] = unit.arrival;
    model.add_unit(unit);
    units_done++;
    frame_units = cfg.n_ts * cfg.l_ts;
    if ((stream.started_unit - 1) % frame_units == 0)
      $display(
          "INFO cycle %0d: unit %0d handed over, %0d + %0d beats compared, %0d errors",
          cycle,
          units_done,
          scoreboard.compared[0],
          scoreboard.compared[1],
          scoreboard.errors
      );
  endfunction

  function void drive_traffic_cycle();
    bmcd_post_burst burst;
    vif.rst_n = 1'b1;
    stream.step();
    if (stream.done_unit != null) hand_over(stream.done_unit);
    if (stream.unit_started) descriptors.unit_started(stream.started_unit, cycle);
    burst = descriptors.step(cycle);
    if (burst != null) model.add_store(burst.desc, cycle + BMCD_TERM_LATENCY + 1);
    lookup.step(cycle, burst != null, (burst != null) ? burst.terminal : 0);
  endfunction

  task next_cycle();
    @(negedge vif.clk);
    cycle++;
    if (cycle > cfg.max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);

    // Skip the first cycle, whose state is the random initial one
    if (cycle > 1) begin
      place_erasures();
      monitor.sample(cycle, reset_low_last);
    end
  endtask

  // Run the model one cycle ahead. Every unit still to come arrives from cycle + 2 on, and every
  // descriptor still to come reaches its store from cycle + 5 on.
  function void place_erasures();
    model.advance(cycle + 1, lane_beats);
    scoreboard.add_expected(lane_beats);
  endfunction

  task run_reset(int length);
    for (int i = 0; i < length; i++) begin
      next_cycle();
      if (i == 0) begin
        scoreboard.flush();
        model.reset();
        stream.stop();
        descriptors.clear();
        lookup.clear();
      end
      drive_reset_cycle();
      reset_low_last = 1;
    end
  endtask

  task run();
    int drain;
    int marked;
    int complete;
    cfg.show();
    run_reset(8);

    // Traffic starts in the first cycle after reset
    drain = 0;
    while (drain < DRAIN_CYCLES) begin
      next_cycle();
      if (cycle == 9 || (restarts > 0 && reset_low_last)) start_traffic();
      reset_low_last = 0;
      if (cfg.reset_cycle > 0 && cycle == cfg.reset_cycle && restarts == 0) begin
        $display("INFO cycle %0d: reset in mid-traffic for %0d cycles", cycle, cfg.reset_length);
        restarts++;
        scoreboard.flush();
        model.reset();
        stream.stop();
        descriptors.clear();
        lookup.clear();
        drive_reset_cycle();
        reset_low_last = 1;
        run_reset(cfg.reset_length - 1);
        continue;
      end
      drive_traffic_cycle();
      if (!stream.active) drain++;
    end
    report();
  endtask

  // Word changes between neighbouring bursts of a slot, and how many of them the preamble and
  // unique word move, against a release timed from the data length alone
  function void check_word_pairs();
    bmcd_post_burst slot_list[BMCD_SLOTS][$];
    bmcd_post_burst old_burst;
    bmcd_post_burst new_burst;
    int pairs;
    int differing;
    int moved;
    int old_word;
    int new_word;
    int ticks;
    longint delay;
    longint boundary;
    longint word_time;
    longint length_only;
    pairs = 0;
    differing = 0;
    moved = 0;
    foreach (gen.bursts[i]) slot_list[gen.bursts[i].slot].push_back(gen.bursts[i]);
    foreach (slot_list[s])
    for (int i = 0; i + 1 < slot_list[s].size(); i++) begin
      old_burst = slot_list[s][i];
      new_burst = slot_list[s][i+1];
      if (old_burst.effective_rate() != new_burst.effective_rate()) continue;
      pairs++;
      old_word = lookup.term_error[old_burst.terminal] ? 0 : lookup.term_freq[old_burst.terminal];
      new_word = lookup.term_error[new_burst.terminal] ? 0 : lookup.term_freq[new_burst.terminal];
      if (old_word != 0 && new_word != 0 && old_word != new_word) differing++;

      // Compare word times in absolute ticks
      ticks = old_burst.symbol_ticks();
      delay = bmcd_post_generator::chain_delay(old_burst.effective_rate());
      boundary = new_burst.start + 12 - ticks / 2;
      word_time = old_burst.last_symbol() + ticks / 2 + delay;
      if (boundary < word_time) word_time = boundary;
      length_only = old_burst.start + longint'(old_burst.length - 1) * ticks + ticks / 2 + delay;
      if (length_only < word_time) moved++;
    end
    $display("MEASURE word_pairs %0d with_different_nonzero_words %0d moved_by_header %0d", pairs,
             differing, moved);
    if (cfg.mode == "preamble") begin
      if (pairs == 0) scoreboard.fail("no pair of neighbouring bursts");
      if (differing != pairs)
        scoreboard.fail($sformatf(
                        "%0d of %0d pairs change to a different nonzero word", differing, pairs));
      if (cfg.header_symbols > 0 && moved != pairs)
        scoreboard.fail($sformatf("the header moves the word time of %0d of %0d pairs", moved, pairs
                        ));
    end
  endfunction

  // An erasure marker on its own lane, as the descriptor sent with ERASE added
  function bit is_erasure_of(bmcd_post_burst burst, bmcd_post_beat beat, int lane);
    bit [BMCD_DESC_W-1:0] desc;
    bit plan_error;
    desc = burst.desc;
    plan_error = desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR];
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    if (!plan_error && lookup.term_error[burst.terminal])
      desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b1;
    if (lane != burst.slot / (BMCD_SLOTS / 2) || beat.slot != burst.slot) return 0;
    if (beat.tag != gen.tag_of(burst.start) || beat.rate != burst.effective_rate()) return 0;
    return beat.desc == desc;
  endfunction

  // Every erasure of the stimulus leaves exactly once, and lane 0 fills its queue
  function void check_erasure_queue();
    bmcd_post_burst wanted[$];
    int count;
    int seen;
    wanted.push_back(gen.expiry_burst);
    foreach (gen.hold_list[i]) wanted.push_back(gen.hold_list[i]);
    foreach (gen.erased_list[i]) wanted.push_back(gen.erased_list[i]);
    foreach (wanted[i]) begin
      count = 0;
      foreach (scoreboard.erasures_seen[j])
      count += is_erasure_of(wanted[i], scoreboard.erasures_seen[j], scoreboard.erasure_lanes[j]);
      if (count != 1)
        scoreboard.fail($sformatf("erasure of %s left %0d times", wanted[i].describe(), count));
    end
    seen = scoreboard.erasures_seen.size();
    $display("MEASURE erasures expected %0d seen %0d", wanted.size(), seen);
    if (seen != wanted.size())
      scoreboard.fail($sformatf("%0d erasures left for %0d made", seen, wanted.size()));
    if (monitor.erase_peak[0] < ERASURE_QUEUE_DEPTH)
      scoreboard.fail($sformatf(
                      "lane 0 erasure queue reached %0d of %0d entries",
                      monitor.erase_peak[0],
                      ERASURE_QUEUE_DEPTH
                      ));
  endfunction

  // Each erasure of the stimulus leaves in the first cycle from BMCD_TERM_LATENCY + 6 after its
  // desc_valid in which its lane sends nothing else, judged from the lane output alone. An idle
  // lane sends it at that very cycle, and a lane busy with open rate code 0 blocks only after the
  // last beat of its unit.
  function void check_erasure_cycles();
    longint earliest;
    longint seen;
    int lane;
    int waited;
    waited = 0;
    foreach (gen.erased_list[i]) begin
      seen = -1;
      lane = gen.erased_list[i].slot / (BMCD_SLOTS / 2);
      foreach (scoreboard.erasures_seen[j])
      if (is_erasure_of(
              gen.erased_list[i], scoreboard.erasures_seen[j], scoreboard.erasure_lanes[j]
          ))
        seen = scoreboard.erasure_cycles[j];
      if (seen < 0 || gen.erased_list[i].issued < 0) begin
        scoreboard.fail($sformatf("erasure of %s never left", gen.erased_list[i].describe()));
        continue;
      end
      earliest = gen.erased_list[i].issued + BMCD_TERM_LATENCY + 6;
      $display("MEASURE erasure slot %0d desc_valid %0d leaves %0d after %0d cycles",
               gen.erased_list[i].slot, gen.erased_list[i].issued, seen,
               seen - gen.erased_list[i].issued);
      if (seen < earliest)
        scoreboard.fail($sformatf(
                        "erasure of slot %0d left in cycle %0d, before %0d",
                        gen.erased_list[i].slot,
                        seen,
                        earliest
                        ));
      for (longint c = earliest; c < seen; c++)
      if (!scoreboard.lane_busy[lane].exists(c))
        scoreboard.fail($sformatf(
                        "erasure of slot %0d left in cycle %0d, although cycle %0d was free",
                        gen.erased_list[i].slot,
                        seen,
                        c
                        ));
      if (cfg.mode == "eidle" && seen != earliest)
        scoreboard.fail($sformatf(
                        "erasure of slot %0d took %0d cycles in an idle lane",
                        gen.erased_list[i].slot,
                        seen - gen.erased_list[i].issued
                        ));
      if (seen > earliest && !scoreboard.is_erasure_at(lane, seen - 1)) waited++;
    end

    // The busy lane must make the first erasure wait for the end of its unit
    if (cfg.mode == "ebusy" && waited == 0)
      scoreboard.fail("no erasure waited for the lane's own beats");
    $display("MEASURE erasures_after_own_beats %0d of %0d", waited, gen.erased_list.size());
  endfunction

  // Each burst forced off between its switch and its marker leaves once as an erasure, in the block
  // of the unit that the plan and the enables give, so between 39 cycles after that unit reaches
  // the lanes and 39 cycles after the next one does. A burst forced off only before its start gets
  // its own marker and no erasure.
  function void check_forced();
    longint unit;
    longint seen;
    longint earliest;
    longint latest;
    int lane;
    int count;
    foreach (gen.forced_list[i]) begin
      unit  = gen.forced_units[i];
      lane  = gen.forced_list[i].slot / (BMCD_SLOTS / 2);
      count = 0;
      seen  = -1;
      foreach (scoreboard.erasures_seen[j])
      if (is_erasure_of(
              gen.forced_list[i], scoreboard.erasures_seen[j], scoreboard.erasure_lanes[j]
          )) begin
        count++;
        seen = scoreboard.erasure_cycles[j];
      end
      if (count != 1 || !arrivals.exists(unit) || !arrivals.exists(unit + 1)) begin
        scoreboard.fail($sformatf(
                        "%s left %0d erasures, expected one in unit %0d",
                        gen.forced_list[i].describe(),
                        count,
                        unit
                        ));
        continue;
      end
      earliest = arrivals[unit] + 39;
      latest   = arrivals[unit+1] + 38;
      $display(
          "MEASURE forced slot %0d start unit %0d erased in cycle %0d, unit %0d spans %0d to %0d",
          gen.forced_list[i].slot, gen.start_unit(gen.forced_list[i]), seen, unit, earliest,
          latest);
      if (seen < earliest || seen > latest)
        scoreboard.fail($sformatf(
                        "%s erased in cycle %0d, outside unit %0d (%0d to %0d)",
                        gen.forced_list[i].describe(),
                        seen,
                        unit,
                        earliest,
                        latest
                        ));
    end
    foreach (gen.released_list[i]) begin
      count = 0;
      foreach (scoreboard.erasures_seen[j])
      if (is_erasure_of(
              gen.released_list[i], scoreboard.erasures_seen[j], scoreboard.erasure_lanes[j]
          ))
        count++;
      if (count != 0 || gen.released_list[i].markers != 1)
        scoreboard.fail($sformatf(
                        "%s released before its start has %0d markers and %0d erasures",
                        gen.released_list[i].describe(),
                        gen.released_list[i].markers,
                        count
                        ));
    end
    $display("MEASURE forced_erasures %0d not placed by the model %0d", gen.forced_list.size(),
             scoreboard.unplaced_forced);
  endfunction

  function void report();
    int marked;
    int complete;
    int switched;
    int followed;
    scoreboard.check_drained();
    foreach (gen.pairs[i]) begin
      bmcd_post_rate_pair pair;
      pair = gen.pairs[i];
      $display(
          "MEASURE pair slot %0d rate %0d to %0d gap %0d guard %0d: old on-time %0d of %0d markers %0d, new on-time %0d of %0d markers %0d",
          pair.old_burst.slot, pair.old_burst.rate, pair.new_burst.rate, pair.gap, pair.guard,
          pair.old_burst.on_time, pair.old_burst.length, pair.old_burst.markers,
          pair.new_burst.on_time, pair.new_burst.length, pair.new_burst.markers);
    end
    scoreboard.check_bursts(cfg.require_markers, cfg.mode != "noguard", marked, complete);
    if (lookup.errors > 0) scoreboard.fail($sformatf("%0d lookup timing errors", lookup.errors));
    if (monitor.quiet_errors > 0)
      scoreboard.fail($sformatf("%0d beats in or right after reset", monitor.quiet_errors));
    if (scoreboard.unmatched_markers > 0)
      $display("INFO %0d markers matched no planned burst", scoreboard.unmatched_markers);
    $display("MEASURE samples_rate0 %0d", scoreboard.samples[0]);
    $display("MEASURE samples_rate1 %0d", scoreboard.samples[1]);
    $display("MEASURE samples_rate2 %0d", scoreboard.samples[2]);
    $display("MEASURE on_time_rate0 %0d rate1 %0d rate2 %0d", scoreboard.on_time[0],
             scoreboard.on_time[1], scoreboard.on_time[2]);
    $display("MEASURE markers %0d", scoreboard.markers);
    $display("MEASURE beats_lane0 %0d beats_lane1 %0d", scoreboard.compared[0],
             scoreboard.compared[1]);
    $display("MEASURE bursts %0d with_one_marker %0d complete %0d", gen.bursts.size(), marked,
             complete);
    $display("MEASURE lookups term %0d phase %0d descriptors %0d", lookup.term_lookups,
             lookup.phase_lookups, descriptors.issued);
    check_word_pairs();
    switched = gen.switched_on_time(followed);
    $display("MEASURE on_time_after_next_switch %0d of %0d in bursts followed by another",
             switched, followed);
    $display("MEASURE tag_steps_back %0d", scoreboard.order_steps_back);
    $display("MEASURE dropped_by_reset %0d", scoreboard.dropped_by_reset);
    $display("MEASURE cycles %0d units_done %0d", cycle, units_done);
    $display("MEASURE erasure_queue_peak lane0 %0d lane1 %0d", monitor.erase_peak[0],
             monitor.erase_peak[1]);
    if (cfg.mode == "equeue") check_erasure_queue();
    if (cfg.mode == "eidle" || cfg.mode == "ebusy") check_erasure_cycles();
    if (cfg.mode == "forced") check_forced();
    if (scoreboard.compared[0] + scoreboard.compared[1] == 0)
      scoreboard.fail("no beat was compared");
    if (cfg.inject > 0) begin
      if (scoreboard.errors != 1)
        $fatal(1, "corrupted beat gave %0d errors, not 1", scoreboard.errors);
      $display("INFO the corrupted beat was caught and nothing else failed");
    end else if (scoreboard.errors > 0) $fatal(1, "%0d errors", scoreboard.errors);
  endfunction
endclass
