// Monitor bench tests of stream timing, included in the environment class

// Slot beats waiting to be sent, in order
bmcd_tmon_beat_t waiting_beats[int][$];

function bmcd_tmon_beat_t sample_beat(bmcd_tmon_stream stream, int index);
  bmcd_tmon_beat_t beat;
  beat = idle_beat();
  beat.valid = 1'b1;
  beat.marker = 1'b0;
  beat.slot = stream.slot;
  beat.tag = tag_of(stream.tick_of(index));
  beat.rate = stream.rate;
  beat.on_time = (stream.tick_of(index) % (2 * stream.step())) == 0;
  beat.data = {16'(stream.sample_q[index]), 16'(stream.sample_i[index])};
  beat.desc = '0;
  return beat;
endfunction

// Sample index at which a burst's context closes
static function int close_index(bmcd_tmon_stream stream, bmcd_tmon_burst burst);
  int position;
  position = (burst.kind == BMCD_TYPE_ACQ) ? 2 * burst.length + 14 : 2 * burst.length - 1;
  return int'((burst.origin - stream.first_tick) / stream.step()) + position;
endfunction

// Queue the beats of a built stream from one sample index up to another, markers included
function void queue_beats(int slot, int first, int last);
  bmcd_tmon_stream stream;
  stream = streams[slot];
  for (int index = first; index <= last && index < stream.count; index++) begin
    if (stream.markers.exists(index))
      waiting_beats[slot].push_back(marker_beat(stream.markers[index]));
    waiting_beats[slot].push_back(sample_beat(stream, index));
  end
endfunction

// Send the queued beats, slots of a lane in turn, opening markers at least 8 cycles apart
task automatic send_queued();
  bmcd_tmon_beat_t lane_beats[2];
  longint last_marker[2];
  int order[2][$];
  int slot;
  bit sent;
  bit left;
  last_marker = '{-8, -8};
  foreach (waiting_beats[s]) order[s>=32].push_back(s);
  do begin
    left = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_beats[lane] = idle_beat();
      sent = 1'b0;
      for (int turn = 0; turn < order[lane].size() && !sent; turn++) begin
        slot = order[lane][0];
        order[lane].push_back(order[lane].pop_front());
        if (waiting_beats[slot].size() == 0) continue;
        if (waiting_beats[slot][0].marker && cycle + 1 - last_marker[lane] < 8) continue;
        lane_beats[lane] = waiting_beats[slot].pop_front();
        if (lane_beats[lane].marker) last_marker[lane] = cycle + 1;
        sent = 1'b1;
      end
    end
    tick(lane_beats);
    foreach (waiting_beats[s]) if (waiting_beats[s].size() > 0) left = 1'b1;
  end while (left);
  waiting_beats.delete();
endtask

// Send one marker on a lane in the next cycle, the other lane idle
task automatic send_marker(int lane, bmcd_tmon_burst burst);
  bmcd_tmon_beat_t lane_beats[2];
  lane_beats[0] = idle_beat();
  lane_beats[1] = idle_beat();
  lane_beats[lane] = marker_beat(burst);
  tick(lane_beats);
endtask

// Wait for every beat the model owes, then for strays
task automatic finish_timing();
  int waited;
  waited = 0;
  while ((model.expected.size() > 0 || model.busy() > 0) && waited < 4000) begin
    idle(1);
    waited++;
  end
  idle(600);
  foreach (model.expected[key]) error($sformatf("no beat for %s", model.expected[key].show()));
  if (model.busy() > 0) error($sformatf("%0d contexts never released", model.busy()));
  check_outcomes();
  check_counters();
endtask

// Eight busy contexts, and a marker one cycle before the result beat that frees one of them
task automatic test_reuse();
  bmcd_tmon_burst old_bursts[8];
  bmcd_tmon_burst refused;
  bmcd_tmon_burst reused;
  int close_at;
  longint closing;
  longint result;
  gap_percent = 0;
  $display("INFO context reuse, a marker in the cycle before the freeing result beat");
  start(40, 8);

  // Context 0 measures an acquisition burst, the other seven stay open until their time-out
  foreach (ALL_SLOTS[index]) begin
    old_bursts[index] = plan(ALL_SLOTS[index], 0, (index == 0) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC,
                             (index == 0) ? 96 : 128, 0, (index == 0) ? 2.3 : 0.05 * index);
    old_bursts[index].expect_cause = (index == 0) ? BMCD_CAUSE_NONE : BMCD_CAUSE_RELOCK;
    old_bursts[index].expect_outside = 0;
  end
  refused = plan(37, 0, BMCD_TYPE_SYNC, 128, 1, 0.0);
  refused.expect_cause = BMCD_CAUSE_NO_MONITOR;
  reused = plan(5, 0, BMCD_TYPE_ACQ, 96, 1, -3.4);
  reused.expect_cause = BMCD_CAUSE_NONE;
  reused.expect_outside = 0;
  foreach (ALL_SLOTS[index]) streams[ALL_SLOTS[index]].build();
  streams[5].build();

  // Open all eight, stopping slot 3 short of its closing sample and the others halfway
  close_at = close_index(streams[3], old_bursts[0]);
  foreach (ALL_SLOTS[index])
    queue_beats(ALL_SLOTS[index], 0, (index == 0) ? close_at - 4 : 160);
  send_queued();
  idle(5);
  if (model.open_contexts() != 8) error("reuse: eight contexts not open");

  // Close context 0 alone, so its result comes 51 cycles after the closing sample
  queue_beats(3, close_at - 3, close_at);
  send_queued();
  closing = cycle;
  old_bursts[0].expect_cycle = closing + 51;
  idle(4);
  result = model.result_at[0];
  $display("INFO reuse: closing sample in cycle %0d, model result in cycle %0d", closing, result);
  if (result != closing + 51) error($sformatf("reuse: model result in cycle %0d", result));

  // A marker two cycles ahead finds no context, one cycle ahead takes context 0
  idle(int'(result - 3 - cycle));
  send_marker(1, refused);
  refused.expect_cycle = result + 1;
  send_marker(0, reused);
  if (cycle != result - 1) error("reuse: marker not in the cycle before the result");
  if (model.contexts[0] == null || model.context_key[0] != reused.key())
    error("reuse: model did not load context 0 with the new burst");

  // The new burst runs to its close and gets a result of its own samples only
  queue_beats(5, 0, close_index(streams[5], reused));
  void'(waiting_beats[5].pop_front());
  send_queued();
  reused.expect_cycle = cycle + 51;
  finish_timing();
  $display("MEASURE tmon_reuse_marker_lead_cycles 1");
  if (model.no_monitor != 1) error($sformatf("%0d no-monitor misses, stated 1", model.no_monitor));
endtask

// Erased markers back to back, with a result beat on the cycle the third miss is due
task automatic test_miss_spacing();
  bmcd_tmon_burst aborted;
  bmcd_tmon_burst erased[8];
  bit [BMCD_DESC_FLAGS_W-1:0] flags;
  longint abort_cycle;
  longint first;
  longint stated[8];
  gap_percent = 0;
  $display("INFO miss spacing, eight erased markers and a result beat among their misses");
  start(40, 8);

  // A context closed by an abort marker has its beat 24 cycles later
  aborted = plan(3, 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
  aborted.expect_cause = BMCD_CAUSE_RELOCK;
  send_marker(0, aborted);
  idle(8);
  flags = aborted.flags;
  aborted.flags[BMCD_FLAG_RELOCK] = 1'b1;
  send_marker(0, aborted);
  aborted.flags = flags;
  abort_cycle = cycle;
  aborted.expect_cycle = abort_cycle + 24;

  // Misses of markers from cycle first on are due 3 cycles after the first and 4 apart
  first = abort_cycle + 13;
  for (int index = 0; index < 8; index++) begin
    erased[index] = plan(32 + index, 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
    erased[index].flags[BMCD_FLAG_ERASE] = 1'b1;
    erased[index].expect_cause = BMCD_CAUSE_PLAN_ERROR;
  end

  // The result takes the third due cycle, so that miss and every later one move by a cycle
  foreach (stated[index]) begin
    stated[index] = first + 3 + 4 * index + ((index >= 2) ? 1 : 0);
    erased[index].expect_cycle = stated[index];
  end
  if (aborted.expect_cycle != first + 11) $fatal(1, "miss spacing: result not on a due cycle");
  idle(int'(first - 1 - cycle));
  foreach (erased[index]) send_marker(1, erased[index]);
  finish_timing();
  foreach (erased[index])
    if (erased[index].seen != null)
      $display("INFO miss %0d in cycle %0d, stated %0d", index, erased[index].seen.cycle,
               stated[index]);
  $display("MEASURE tmon_miss_spacing_last_cycles %0d", stated[7] - first);
endtask


// Closing samples two cycles and one cycle before frame_relock
task automatic test_relock_edge();
  bmcd_tmon_burst early;
  bmcd_tmon_burst late;
  bmcd_tmon_beat_t lane_beats[2];
  longint relock_cycle;
  gap_percent = 0;
  $display("INFO closing samples in cycles R - 2 and R - 1 of a re-lock in cycle R");
  start(40, 8);
  early = plan(3, 0, BMCD_TYPE_SYNC, 64, 0, 0.1);
  early.expect_cause = BMCD_CAUSE_NONE;
  late = plan(32, 0, BMCD_TYPE_SYNC, 64, 0, -0.1);
  late.expect_cause = BMCD_CAUSE_RELOCK;
  streams[3].build();
  streams[32].build();
  queue_beats(3, 0, close_index(streams[3], early) - 1);
  queue_beats(32, 0, close_index(streams[32], late) - 1);
  send_queued();
  idle(3);

  // Lane 0 closes in R - 2 and keeps its measurement, lane 1 closes in R - 1 and is missed
  lane_beats[0] = sample_beat(streams[3], close_index(streams[3], early));
  lane_beats[1] = idle_beat();
  tick(lane_beats);
  lane_beats[0] = idle_beat();
  lane_beats[1] = sample_beat(streams[32], close_index(streams[32], late));
  tick(lane_beats);
  idle(1);
  relock_cycle = cycle;
  vif.frame_relock = 1'b1;
  model.relock(cycle);
  idle(1);
  vif.frame_relock = 1'b0;

  // The measured context issues six jobs from R + 2, the relock job follows its last one
  early.expect_cycle = relock_cycle + 28;
  late.expect_cycle  = relock_cycle + 29;
  finish_timing();
  $display("MEASURE tmon_relock_edge_beats %0d and %0d cycles after the re-lock",
           (early.seen != null) ? early.seen.cycle - relock_cycle : -1,
           (late.seen != null) ? late.seen.cycle - relock_cycle : -1);
endtask

// Missed markers on both lanes in every cycle until the miss queue is full and loses some
task automatic test_miss_queue_full();
  localparam int FLOOD = 48;
  localparam int AFTER = 8;
  bmcd_tmon_burst opened[8];
  bmcd_tmon_burst flood[2][$];
  bmcd_tmon_burst after[$];
  bmcd_tmon_burst burst;
  bmcd_tmon_beat_t lane_beats[2];
  int flag_kinds[3] = '{BMCD_FLAG_ERASE, BMCD_FLAG_RELOCK, BMCD_FLAG_PLAN_ERROR};
  longint first;
  longint restart;
  longint leave[$];
  int stated_lost;
  int depth_max;
  gap_percent = 0;
  depth_max = 0;
  $display("INFO miss queue full, %0d missed markers on both lanes in %0d cycles", 2 * FLOOD,
           FLOOD);
  start(40, 8);

  // Eight open contexts, which stay open until their time-out
  foreach (ALL_SLOTS[index]) begin
    opened[index] = plan(ALL_SLOTS[index], 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
    opened[index].expect_cause = BMCD_CAUSE_RELOCK;
  end
  for (int index = 0; index < 4; index++) begin
    for (int lane = 0; lane < 2; lane++) lane_beats[lane] = marker_beat(opened[4*lane+index]);
    tick(lane_beats);
    idle(7);
  end
  idle(20);
  if (model.open_contexts() != 8) error("miss queue full: eight contexts not open");

  // Flagged markers, with plain markers on lane 0 in the first cycle and in the 41st
  for (int index = 0; index < FLOOD; index++) begin
    for (int lane = 0; lane < 2; lane++) begin
      burst = plan(32 * lane + index % 32, 0, (index % 3 == 1) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC,
                   128, 1 + index / 32, 0.0);
      if (lane == 0 && (index == 0 || index == 40)) begin
        burst.expect_cause = BMCD_CAUSE_NO_MONITOR;
      end else begin
        case (flag_kinds[(index+lane)%3])
          BMCD_FLAG_ERASE: burst.expect_cause = BMCD_CAUSE_PLAN_ERROR;
          BMCD_FLAG_RELOCK: begin
            burst.flags[BMCD_FLAG_ERASE] = 1'b1;
            burst.expect_cause = BMCD_CAUSE_RELOCK;
          end
          default: burst.expect_cause = BMCD_CAUSE_PLAN_ERROR;
        endcase
        burst.flags[flag_kinds[(index+lane)%3]] = 1'b1;
      end
      flood[lane].push_back(burst);
    end
  end

  // Eight more on lane 1 once the queue has room again
  for (int index = 0; index < AFTER; index++) begin
    burst = plan(32 + index, 0, BMCD_TYPE_SYNC, 128, 3, 0.0);
    burst.flags[BMCD_FLAG_ERASE] = 1'b1;
    burst.expect_cause = BMCD_CAUSE_PLAN_ERROR;
    after.push_back(burst);
  end

  // Stated outcome. A miss evaluated in cycle e leaves in e + 2 or 4 cycles after the miss
  // before it, and it is lost when 64 misses that entered before it, or on lane 0 in its own
  // cycle, leave after e. No result beat falls in these cycles.
  first = cycle + 1;
  restart = first + FLOOD + 40;
  stated_lost = 0;
  for (int index = 0; index < FLOOD + AFTER; index++) begin
    for (int lane = 0; lane < 2; lane++) begin
      longint evaluated;
      int queued;
      if (index < FLOOD) begin
        burst = flood[lane][index];
        evaluated = first + 1 + index;
      end else begin
        if (lane == 0) continue;
        burst = after[index-FLOOD];
        evaluated = restart + 1 + index - FLOOD;
      end
      queued = 0;
      foreach (leave[j]) if (leave[j] > evaluated) queued++;
      if (queued >= 64) begin
        burst.expect_cause = NO_BEAT;
        stated_lost++;
        continue;
      end
      leave.push_back((leave.size() == 0 || leave[$] + 4 < evaluated + 2) ? evaluated + 2 :
                          leave[$] + 4);
      burst.expect_cycle = leave[$];
    end
  end
  if (flood[0][40].expect_cause != NO_BEAT) $fatal(1, "bench: the second plain marker is kept");
  foreach (after[index])
    if (after[index].expect_cause == NO_BEAT) $fatal(1, "bench: a miss after the flood is lost");

  // Send the flood, then the eight after it
  for (int index = 0; index < FLOOD; index++) begin
    for (int lane = 0; lane < 2; lane++) lane_beats[lane] = marker_beat(flood[lane][index]);
    tick(lane_beats);
    if (vif.miss_depth > depth_max) depth_max = vif.miss_depth;
  end
  if (cycle != first + FLOOD - 1) $fatal(1, "bench: flood not in consecutive cycles");
  while (cycle < restart) begin
    idle(1);
    if (vif.miss_depth > depth_max) depth_max = vif.miss_depth;
  end
  foreach (after[index]) send_marker(1, after[index]);
  finish_timing();

  $display("MEASURE tmon_miss_queue_full_lost %0d, stated %0d, model %0d", vif.stat_lost,
           stated_lost, model.lost);
  $display("MEASURE tmon_miss_queue_full_depth_max %0d of 64", depth_max);
  $display("MEASURE tmon_miss_queue_full_no_monitor %0d", vif.stat_no_monitor);
  if (model.lost != stated_lost || vif.stat_lost != stated_lost)
    error($sformatf("%0d misses lost, model %0d, stated %0d", vif.stat_lost, model.lost,
                    stated_lost));
  if (model.no_monitor != 2 || vif.stat_no_monitor != 2)
    error($sformatf("%0d no-monitor misses, model %0d, stated 2", vif.stat_no_monitor,
                    model.no_monitor));
  if (depth_max != 64) error($sformatf("miss queue reached %0d, not 64", depth_max));
endtask

// Abort marker of a burst with the burst's own closing sample one cycle and two cycles before it
function bmcd_tmon_beat_t abort_beat(bmcd_tmon_burst burst);
  bmcd_tmon_beat_t beat;
  bit [BMCD_DESC_FLAGS_W-1:0] flags;
  flags = burst.flags;
  burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
  beat = marker_beat(burst);
  burst.flags = flags;
  return beat;
endfunction

task automatic test_abort_edge();
  bmcd_tmon_burst taken;
  bmcd_tmon_burst kept;
  bmcd_tmon_beat_t lane_beats[2];
  longint abort_cycle;
  gap_percent = 0;
  $display("INFO abort markers one and two cycles after the closing samples of their bursts");
  start(40, 8);
  taken = plan(3, 0, BMCD_TYPE_SYNC, 64, 0, 0.1);
  taken.expect_cause = BMCD_CAUSE_RELOCK;
  kept = plan(32, 0, BMCD_TYPE_SYNC, 64, 0, -0.1);
  kept.expect_cause = BMCD_CAUSE_NONE;
  streams[3].build();
  streams[32].build();
  queue_beats(3, 0, close_index(streams[3], taken) - 1);
  queue_beats(32, 0, close_index(streams[32], kept) - 1);
  send_queued();
  idle(3);
  if (model.open_contexts() != 2) error("abort edge: two contexts not open");

  // Both closing samples in m - 1, the abort of lane 0 in m and that of lane 1 in m + 1
  lane_beats[0] = sample_beat(streams[3], close_index(streams[3], taken));
  lane_beats[1] = sample_beat(streams[32], close_index(streams[32], kept));
  tick(lane_beats);
  lane_beats[0] = abort_beat(taken);
  lane_beats[1] = idle_beat();
  tick(lane_beats);
  abort_cycle = cycle;
  lane_beats[0] = idle_beat();
  lane_beats[1] = abort_beat(kept);
  tick(lane_beats);

  // Context 0 closes by its abort in m + 1 and issues one empty job in m + 3. Context 1 closes
  // by its sample in m + 1 as well and issues six jobs from m + 4.
  taken.expect_cycle = abort_cycle + 24;
  kept.expect_cycle  = abort_cycle + 30;
  finish_timing();
  $display("MEASURE tmon_abort_edge_beats %0d and %0d cycles after the abort marker",
           (taken.seen != null) ? taken.seen.cycle - abort_cycle : -1,
           (kept.seen != null) ? kept.seen.cycle - abort_cycle : -1);
endtask
