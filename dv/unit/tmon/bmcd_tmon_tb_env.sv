// Monitor bench environment and tests

typedef struct {
  bit valid;
  bit marker;
  int slot;
  bit [BMCD_TAG_W-1:0] tag;
  int rate;
  bit on_time;
  bit [31:0] data;
  bit [BMCD_DESC_W-1:0] desc;
} bmcd_tmon_beat_t;

class bmcd_tmon_env;
  static int UNIT_CYCLES = BMCD_UNIT_CYCLES;
  static int RESULT_LATENCY = 240;
  static int NO_BEAT = -2;
  static int LANE0_SLOTS[4] = '{3, 9, 17, 30};
  static int LANE1_SLOTS[4] = '{32, 40, 51, 63};

  virtual bmcd_tmon_tb_if vif;
  bmcd_mon_model model;

  // Frame layout and signal
  int l_ts;
  int n_ts;
  int frame_ticks;
  int frame0;
  real esn0_db;
  real level;
  int gap_percent;

  // Traffic of the current segment
  bmcd_tmon_stream streams[int];
  bmcd_tmon_burst bursts[$];
  bmcd_tmon_burst by_key[int];

  longint cycle;
  longint stop_cycle;
  int cut_key;
  bit release_pending;
  int errors;
  int differs;
  int beats;
  longint fed;
  longint inject;
  int worst_latency;

  function new(virtual bmcd_tmon_tb_if vif);
    this.vif = vif;
    l_ts = 40;
    n_ts = 4;
    frame0 = 250;
    esn0_db = 10.0;
    level = 80.0;
    gap_percent = 10;
    cycle = 0;
    stop_cycle = -1;
    cut_key = -1;
    release_pending = 1'b0;
    errors = 0;
    differs = 0;
    beats = 0;
    fed = 0;
    if (!$value$plusargs("inject=%d", inject)) inject = 0;
    worst_latency = 0;
    void'($value$plusargs("esn0=%f", esn0_db));
    void'($value$plusargs("level=%f", level));
  endfunction

  function void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Set the frame layout and a fresh model
  function void layout(int l_ts, int n_ts);
    this.l_ts = l_ts;
    this.n_ts = n_ts;
    frame_ticks = BMCD_UNIT_TICKS * n_ts * l_ts;
    model = new(frame_ticks);
  endfunction

  // Plan one burst in a time slot counted from the segment origin
  function bmcd_tmon_burst plan(int slot, int rate, int kind, int length, int time_slot_count,
                                real timing_offset);
    bmcd_tmon_burst burst;
    int step;
    burst = new();
    burst.slot = slot;
    burst.rate = rate;
    burst.kind = kind;
    burst.length = length;
    burst.time_slot = time_slot_count % n_ts;
    burst.frame = (frame0 + time_slot_count / n_ts) % 256;
    burst.start = burst.time_slot * BMCD_UNIT_TICKS * l_ts;
    burst.origin = longint'(time_slot_count / n_ts) * frame_ticks + burst.start;
    burst.terminal = $urandom % 4096;
    burst.timing_offset = timing_offset;
    burst.level = level;
    burst.phase = 2.0 * bmcd_tmon_stream::PI * ($urandom % 65536) / 65536.0;
    step = $urandom % 2001;
    burst.frequency = (step - 1000) * 5.0e-7;
    if (!streams.exists(slot)) begin
      streams[slot] = new(slot, rate);
      streams[slot].noise_rms = bmcd_tmon_stream::noise_for(level, esn0_db);
    end
    if (streams[slot].rate != rate) $fatal(1, "bench: slot %0d planned at two rates", slot);
    streams[slot].bursts.push_back(burst);
    bursts.push_back(burst);
    by_key[burst.key()] = burst;
    return burst;
  endfunction

  function bmcd_tmon_beat_t idle_beat();
    bmcd_tmon_beat_t beat;
    beat.valid = 1'b0;
    beat.marker = 1'($urandom);
    beat.slot = $urandom % 64;
    beat.tag = BMCD_TAG_W'({$urandom, $urandom});
    beat.rate = $urandom % 4;
    beat.on_time = 1'($urandom);
    beat.data = $urandom;
    beat.desc = BMCD_DESC_W'({$urandom, $urandom, $urandom});
    return beat;
  endfunction

  // Tag of an absolute tick counted from the segment origin
  function bit [BMCD_TAG_W-1:0] tag_of(longint tick);
    bit [BMCD_TAG_W-1:0] tag;
    longint frame_index;
    frame_index = (tick >= 0) ? tick / frame_ticks : (tick - frame_ticks + 1) / frame_ticks;
    tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] = BMCD_FRAME_W'((frame0 + frame_index + 256) % 256);
    tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] = BMCD_TICK_W'(tick - frame_index * frame_ticks);
    return tag;
  endfunction

  // Beats of one lane for one unit, blocks in slot order
  function void unit_beats(int lane, longint unit, ref bmcd_tmon_beat_t list[$]);
    bmcd_tmon_stream stream;
    bmcd_tmon_beat_t beat;
    int last_marker;
    longint first;
    longint last;
    last_marker = -8;
    list.delete();
    foreach (streams[slot]) begin
      if ((slot >= 32) != (lane == 1)) continue;
      stream = streams[slot];
      first  = (unit * BMCD_UNIT_TICKS - stream.first_tick + stream.step() - 1) / stream.step();
      if (unit * BMCD_UNIT_TICKS < stream.first_tick) first = 0;
      last = ((unit + 1) * BMCD_UNIT_TICKS - 1 - stream.first_tick);
      if (last < 0) continue;
      last = last / stream.step();
      if (last >= stream.count) last = stream.count - 1;
      for (longint index = first; index <= last; index++) begin
        if ($urandom % 100 < gap_percent) list.push_back(idle_beat());
        if (stream.markers.exists(int'(index))) begin
          while (list.size() - last_marker < 8) list.push_back(idle_beat());
          last_marker = list.size();
          beat = idle_beat();
          beat.valid = 1'b1;
          beat.marker = 1'b1;
          beat.slot = slot;
          beat.tag = tag_of(stream.markers[int'(index)].origin);
          beat.rate = stream.rate;
          beat.on_time = 1'b0;
          beat.data = '0;
          beat.desc = stream.markers[int'(index)].desc();
          list.push_back(beat);
        end
        beat = idle_beat();
        beat.valid = 1'b1;
        beat.marker = 1'b0;
        beat.slot = slot;
        beat.tag = tag_of(stream.tick_of(int'(index)));
        beat.rate = stream.rate;
        beat.on_time = (stream.tick_of(int'(index)) % (2 * stream.step())) == 0;
        beat.data = {16'(stream.sample_q[index]), 16'(stream.sample_i[index])};
        beat.desc = '0;
        list.push_back(beat);
      end
    end
  endfunction

  // Opening or flagged marker of a burst, sent alone
  function bmcd_tmon_beat_t marker_beat(bmcd_tmon_burst burst);
    bmcd_tmon_beat_t beat;
    beat = idle_beat();
    beat.valid = 1'b1;
    beat.marker = 1'b1;
    beat.slot = burst.slot;
    beat.tag = tag_of(burst.origin);
    beat.rate = burst.rate;
    beat.on_time = 1'b0;
    beat.data = '0;
    beat.desc = burst.desc();
    return beat;
  endfunction

  // Drive both lanes for one cycle and show them to the model
  task automatic drive(bmcd_tmon_beat_t lane_beats[2]);
    if (vif.rst_n) model.advance(cycle + 1);
    for (int lane = 0; lane < 2; lane++) begin
      vif.s_valid[lane] = lane_beats[lane].valid;
      vif.s_marker[lane] = lane_beats[lane].marker;
      vif.s_slot[lane] = 6'(lane_beats[lane].slot);
      vif.s_tag[lane] = lane_beats[lane].tag;
      vif.s_rate[lane] = 2'(lane_beats[lane].rate);
      vif.s_on_time[lane] = lane_beats[lane].on_time;
      vif.s_data[lane] = lane_beats[lane].data;
      vif.s_saturated[lane] = 1'($urandom);
      vif.s_coef_error[lane] = 1'($urandom);
      vif.s_desc[lane] = lane_beats[lane].desc;
      if (!vif.rst_n || !lane_beats[lane].valid) continue;
      model.slot_beat(lane_beats[lane].slot, cycle);
      if (lane_beats[lane].marker) begin
        void'(model.marker(lane_beats[lane].desc, cycle));
        if (key_of(lane_beats[lane].desc) == cut_key) stop_cycle = cycle + 1;
      end else begin
        fed++;

        // Corrupt one sample in the model's view only, to prove that the scoreboard can fail
        if (fed == inject) lane_beats[lane].data[8] = !lane_beats[lane].data[8];
        model.sample(lane_beats[lane].slot, lane_beats[lane].tag, lane_beats[lane].on_time,
                     lane_beats[lane].data, cycle);
      end
    end
  endtask

  // Take the measurement beat of this cycle
  function void observe();
    bmcd_mon_meas seen;
    bmcd_mon_meas want;
    bmcd_mon_meas due;
    int latency;
    due = model.due_at(cycle);
    if (vif.rst_n && vif.stat_lost != model.lost_by(cycle))
      error($sformatf("stat_lost %0d, model %0d", vif.stat_lost, model.lost_by(cycle)));
    if (!vif.m_meas_valid) begin
      if (due != null) error($sformatf("no beat, model gives %s in this cycle", due.show()));
      return;
    end
    beats++;
    seen = new();
    seen.kind = vif.m_meas_type;
    seen.cause = vif.m_meas_cause;
    seen.outside = vif.m_meas_outside;
    seen.terminal = vif.m_meas_terminal;
    seen.frame = vif.m_meas_frame;
    seen.slot = vif.m_meas_slot;
    seen.time_slot = vif.m_meas_time_slot;
    seen.offset = int'($signed(vif.m_meas_offset));
    seen.fraction = int'($signed(vif.m_meas_fraction));
    seen.frequency = int'($signed(vif.m_meas_frequency));
    seen.cycle = cycle;
    if (!vif.rst_n) begin
      error($sformatf("beat during reset: %s", seen.show()));
      return;
    end
    if (due == null) error($sformatf("beat in a cycle the model leaves empty: %s", seen.show()));
    else if (due.key() != seen.key())
      error($sformatf("beat of another burst\n  seen %s\n  due  %s", seen.show(), due.show()));
    want = model.take_expected(seen.key());
    if (want == null) begin
      error($sformatf("beat not expected: %s", seen.show()));
      return;
    end
    if (!seen.same(want)) differs++;
    if (!seen.same(want))
      error($sformatf(
            "beat differs\n  seen %s\n  want %s (level %0d, peak %0d)",
            seen.show(),
            want.show(),
            want.level,
            want.peak
            ));
    if (want.held) begin
      latency = int'(cycle - want.cycle);
      if (latency > worst_latency) worst_latency = latency;
      if (latency > RESULT_LATENCY)
        error($sformatf("result %0d cycles after its close: %s", latency, seen.show()));
    end
    seen.level = want.level;
    seen.peak = want.peak;
    seen.pair = want.pair;
    seen.level_first = want.level_first;
    seen.level_second = want.level_second;
    if (by_key.exists(seen.key())) by_key[seen.key()].seen = seen;
  endfunction

  task automatic tick(bmcd_tmon_beat_t lane_beats[2]);
    @(negedge vif.clk);
    cycle++;
    observe();
    if (release_pending) begin
      vif.rst_n = 1'b1;
      release_pending = 1'b0;
    end
    drive(lane_beats);
    vif.stat_clear = '0;
  endtask

  task automatic idle(int cycles);
    bmcd_tmon_beat_t lane_beats[2];
    repeat (cycles) begin
      lane_beats[0] = idle_beat();
      lane_beats[1] = idle_beat();
      tick(lane_beats);
    end
  endtask

  // Reset with noise on every input, released so that the next beat is in the first cycle after
  task automatic reset_dut(int cycles);
    vif.rst_n = 1'b0;
    idle(cycles);
    if (vif.stat_measured != 0 || vif.stat_no_monitor != 0 || vif.stat_no_signal != 0 ||
        vif.stat_outside != 0 || vif.stat_lost != 0)
      error("counters not cleared by reset");
    model.reset();
    release_pending = 1'b1;
  endtask

  static function int key_of(bit [BMCD_DESC_W-1:0] desc);
    return (int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]) << 11) |
        (int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]) << 5) |
        int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]);
  endfunction

  // Build the streams and play them unit by unit, stopping early at stop_cycle
  task automatic play();
    bmcd_tmon_beat_t lists[2][$];
    bmcd_tmon_beat_t lane_beats[2];
    longint first_unit;
    longint last_unit;
    int drain;
    first_unit = 0;
    last_unit  = 0;
    foreach (streams[slot]) begin
      streams[slot].build();
      if (streams[slot].first_tick / BMCD_UNIT_TICKS < first_unit)
        first_unit = streams[slot].first_tick / BMCD_UNIT_TICKS;
      if (streams[slot].tick_of(streams[slot].count) / BMCD_UNIT_TICKS > last_unit)
        last_unit = streams[slot].tick_of(streams[slot].count) / BMCD_UNIT_TICKS;
    end
    $display("play: %0d bursts in %0d slots, units %0d to %0d", bursts.size(), streams.size(),
             first_unit, last_unit);
    for (longint unit = first_unit; unit <= last_unit; unit++) begin
      unit_beats(0, unit, lists[0]);
      unit_beats(1, unit, lists[1]);
      for (int offset = 0; offset < UNIT_CYCLES; offset++) begin
        for (int lane = 0; lane < 2; lane++)
        lane_beats[lane] = (lists[lane].size() > 0) ? lists[lane].pop_front() : idle_beat();
        tick(lane_beats);
        if (stop_cycle >= 0 && cycle >= stop_cycle) return;
      end
      if ((unit - first_unit) % 200 == 199)
        $display(
            "play: unit %0d of %0d, cycle %0d, %0d beats",
            unit - first_unit,
            last_unit - first_unit,
            cycle,
            beats
        );
    end

    // Drain, then watch for strays
    drain = 0;
    while ((model.expected.size() > 0 || model.busy() > 0) && drain < 4000) begin
      idle(1);
      drain++;
    end
    idle(600);
    foreach (model.expected[key]) error($sformatf("no beat for %s", model.expected[key].show()));
    if (model.busy() > 0) error($sformatf("%0d contexts never released", model.busy()));
  endtask

  function void clear_segment();
    streams.delete();
    bursts.delete();
  endfunction

  function void check_counters();
    if (vif.stat_measured != model.measured || vif.stat_no_monitor != model.no_monitor ||
        vif.stat_no_signal != model.no_signal || vif.stat_outside != model.outside ||
        vif.stat_lost != model.lost)
      error($sformatf(
            "counters measured %0d no_monitor %0d no_signal %0d outside %0d lost %0d, want %0d %0d %0d %0d %0d",
            vif.stat_measured,
            vif.stat_no_monitor,
            vif.stat_no_signal,
            vif.stat_outside,
            vif.stat_lost,
            model.measured,
            model.no_monitor,
            model.no_signal,
            model.outside,
            model.lost
            ));
    $display("counters: measured %0d, no monitor %0d, no signal %0d, outside %0d, lost %0d",
             vif.stat_measured, vif.stat_no_monitor, vif.stat_no_signal, vif.stat_outside,
             vif.stat_lost);
  endfunction

  // Stated outcome of every burst that must have a beat
  function void check_outcomes();
    foreach (bursts[b]) begin
      if (bursts[b].kind != BMCD_TYPE_SYNC && bursts[b].kind != BMCD_TYPE_ACQ ||
          bursts[b].expect_cause == NO_BEAT) begin
        if (bursts[b].seen != null) error($sformatf("beat for %s", bursts[b].describe()));
        continue;
      end
      if (bursts[b].seen == null) begin
        error($sformatf("no beat seen for %s", bursts[b].describe()));
        continue;
      end
      if (bursts[b].expect_cause >= 0 && bursts[b].seen.cause != bursts[b].expect_cause)
        error($sformatf(
              "cause %0d, stated %0d: %s",
              bursts[b].seen.cause,
              bursts[b].expect_cause,
              bursts[b].describe()
              ));
      if (bursts[b].expect_cycle >= 0 && bursts[b].seen.cycle != bursts[b].expect_cycle)
        error($sformatf(
              "beat in cycle %0d, stated %0d: %s",
              bursts[b].seen.cycle,
              bursts[b].expect_cycle,
              bursts[b].describe()
              ));
      if (bursts[b].expect_outside >= 0 && bursts[b].seen.outside != bursts[b].expect_outside)
        error($sformatf(
              "outside %0d, stated %0d: %s, reported offset %0d fraction %0d peak %0d",
              bursts[b].seen.outside,
              bursts[b].expect_outside,
              bursts[b].describe(),
              bursts[b].seen.offset,
              bursts[b].seen.fraction,
              bursts[b].seen.peak
              ));
    end
  endfunction

  task automatic start(int l_ts, int n_ts);
    layout(l_ts, n_ts);
    vif.frame_relock = 1'b0;
    vif.cfg_frame_ticks = 18'(frame_ticks);
    vif.cfg_signal_level = 16'(model.signal_level);
    vif.cfg_uw_threshold = 6'(model.uw_threshold);
    vif.stat_clear = '0;
    reset_dut(10);
  endtask

  task automatic run(string test);
    case (test)
      "sweep": test_sweep();
      "acquisition": test_acquisition();
      "contexts": test_contexts();
      "no_signal": test_no_signal();
      "reset": test_reset();
      "grid": test_acquisition_grid();
      "relock": test_relock();
      "stopped": test_stopped();
      "paused": test_paused();
      "reuse": test_reuse();
      "miss_spacing": test_miss_spacing();
      "relock_edge": test_relock_edge();
      "miss_queue_full": test_miss_queue_full();
      "abort_edge": test_abort_edge();
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("MEASURE tmon_result_latency_max_cycles %0d", worst_latency);
    $display("checked %0d beats in %0d cycles", beats, cycle);
    if (inject > 0) begin
      if (differs != 1) $fatal(1, "self check: %0d mismatches for one injected fault", differs);
      $display("self check: the injected fault gave exactly one mismatch");
      errors -= differs;
    end
    if (errors > 0) $fatal(1, "%0d errors", errors);
  endtask

  `include "bmcd_tmon_tb_tests.sv"
  `include "bmcd_tmon_tb_timing.sv"
endclass
