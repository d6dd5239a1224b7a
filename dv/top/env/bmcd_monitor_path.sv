// Monitor and report path

// One burst outcome of the monitor model with its model time
class bmcd_monitor_outcome;
  int epoch;
  bmcd_mon_meas meas;
  longint time_stamp;
endclass

// A lane beat on its way to the monitors, with its cycle on the lane output, its place against
// frame_relock and the model time of its results
class bmcd_monitor_beat;
  bmcd_post_beat beat;
  int lane;
  longint cycle;
  longint order;
  longint handed;
  longint time_stamp;
  // Cycles on the lane output, a window for an erasure marker of post's erasure queue. Such a
  // marker leaves in the first cycle after it was queued in which its lane has no other beat,
  // so its window opens in the cycle after the queue cycle.
  longint earliest;
  longint latest;
endclass

// Cycles from a unit's hand-over to the middle of its beats and their results
localparam int MONITOR_BEAT_DELAY = 400;
// Latest lane cycle of an erasure marker after it was queued or handed over, as in the
// demodulator schedule
localparam int MONITOR_UNSCHEDULED_SPREAD = 512;

class bmcd_monitor_path;
  bmcd_schedule schedule;
  bmcd_mon_model contexts;
  bmcd_monitor_outcome outcomes[$];
  int epoch;
  int frames_seen;
  // Lane beats not yet taken by the monitor model, in order
  bmcd_monitor_beat pending[$];
  // RPT_PERIOD_FRAMES writes, by edge
  longint setting_edges[$];
  int setting_values[$];
  // Edge of the reset that ended each epoch
  longint epoch_end[int];
  // Outcomes per burst key, for the one-outcome rule
  int outcome_count[string];
  int signal_level;
  int uw_threshold;

  function new(bmcd_schedule schedule);
    this.schedule = schedule;
    signal_level = 64;
    uw_threshold = 6;
    contexts = new(BMCD_UNIT_TICKS * 4 * 24, signal_level, uw_threshold);
    epoch = 0;
    frames_seen = 0;
    setting_edges.push_back(0);
    setting_values.push_back(4);
  endfunction

  // Register writes that the models follow
  function void set_period_frames(longint edge_index, int value);
    setting_edges.push_back(edge_index);
    setting_values.push_back(value);
  endfunction

  function int period_setting(longint edge_index);
    int value;
    value = setting_values[0];
    foreach (setting_edges[i]) if (setting_edges[i] <= edge_index) value = setting_values[i];
    return value;
  endfunction

  // Reset at an edge starts a new epoch with the register reset values
  function void reset(longint edge_index);
    advance(edge_index);
    pending.delete();
    epoch_end[epoch] = edge_index;
    epoch++;
    contexts = new(contexts.frame_ticks, signal_level, uw_threshold);
    setting_edges.push_back(edge_index);
    setting_values.push_back(4);
  endfunction

  // Frame starts of the current epoch up to an edge
  function void frame_starts(longint edge_index);
    bmcd_frame frame;
    while (frames_seen < schedule.frames.size() &&
           schedule.frames[frames_seen].start <= edge_index) begin
      frame = schedule.frames[frames_seen];
      frames_seen++;
      if (frame.epoch != epoch) continue;
      contexts.frame_ticks = frame.plan.frame_ticks();
    end
  endfunction

  // Take every result the model has made, which frees its context
  function void collect(longint time_stamp);
    int keys[$];
    bmcd_mon_meas meas;
    bmcd_monitor_outcome outcome;
    string key;
    foreach (contexts.expected[k]) keys.push_back(k);
    foreach (keys[i]) begin
      meas = contexts.take_expected(keys[i]);
      outcome = new();
      outcome.epoch = epoch;
      outcome.meas = meas;
      outcome.time_stamp = time_stamp;
      outcomes.push_back(outcome);
      key = $sformatf("%0d:%0d/%0d/%0d", epoch, meas.frame, meas.time_slot, meas.slot);
      outcome_count[key] = outcome_count.exists(key) ? outcome_count[key] + 1 : 1;
    end
  endfunction

  // Beats of a lane that took its unit at an edge. A marker counts from its cycle on the lane
  // output and a sample from the cycle after, in which its context evaluates it, so a closing
  // sample two cycles before frame_relock still closes its burst and one a cycle later does not.
  function void put_lane(int l, ref bmcd_post_beat beats[$], input longint handed);
    bmcd_monitor_beat item;
    int at;
    foreach (beats[b]) begin
      if (beats[b].skipped) continue;
      item = new();
      item.beat = beats[b];
      item.lane = l;
      item.cycle = (beats[b].leave >= 0) ? beats[b].leave : handed;
      item.order = item.cycle + (beats[b].marker ? 0 : 1);
      item.earliest = item.cycle;
      item.latest = item.cycle;
      if (beats[b].lane_cycle < 0) begin
        item.earliest = ((beats[b].queued >= 0) ? beats[b].queued : handed) + 1;
        item.latest = ((beats[b].queued > handed) ? beats[b].queued : handed) +
            MONITOR_UNSCHEDULED_SPREAD + bmcd_post_model::LANE_LATENCY;
      end
      item.handed = handed;
      item.time_stamp = handed + MONITOR_BEAT_DELAY;
      at = pending.size();
      while (at > 0 && (pending[at-1].order > item.order ||
                        (pending[at-1].order == item.order && pending[at-1].lane > l)))
      at--;
      pending.insert(at, item);
    end
  endfunction

  // Beats placed before a cycle go into the model, and contexts whose slot fell silent close
  function void advance(longint limit);
    bmcd_monitor_beat item;
    while (pending.size() > 0 && pending[0].order < limit) begin
      item = pending.pop_front();
      frame_starts(item.handed);
      contexts.expire(item.cycle - 1);
      collect(item.cycle + 30);
      if (item.beat.marker)
        void'(contexts.marker(item.beat.desc, item.cycle, item.earliest, item.latest));
      else
        contexts.sample(item.beat.slot, item.beat.tag, item.beat.on_time, {
                        16'(item.beat.data_q), 16'(item.beat.data_i)}, item.cycle);
      contexts.slot_beat(item.beat.slot, item.cycle);
      collect(item.time_stamp);
    end
    if (limit < (longint'(1) << 59)) begin
      contexts.expire(limit - 1);
      collect(limit + 30);
    end
  endfunction

  // frame_relock closes every open context, after the beats placed before it
  function void relock(longint edge_index);
    advance(edge_index);
    frame_starts(edge_index);
    contexts.relock(edge_index);
    collect(edge_index + 30);
  endfunction

  // Cycle of every outcome on m_meas_*, epoch by epoch. A beat due after the reset that ends
  // its epoch is never sent.
  function void time_outcomes();
    bmcd_mon_meas beats[$];
    for (int e = 0; e <= epoch; e++) begin
      beats.delete();
      foreach (outcomes[i]) if (outcomes[i].epoch == e) beats.push_back(outcomes[i].meas);
      bmcd_mon_timing::schedule(beats, 0);
      bmcd_mon_timing::schedule(beats, 1);
    end
  endfunction

  // Report model fed with the outcomes at their earliest cycles, or at their latest shifted by
  // some cycles, the frame_start pulses one cycle after each frame start, and the resets
  function bmcd_rpt_model report_model(bit late, longint shift);
    bmcd_rpt_model model;
    longint cycle;
    model = new();
    foreach (epoch_end[e]) model.add_reset(epoch_end[e], e + 1);
    foreach (schedule.frames[i])
    model.add_frame_start(schedule.frames[i].start + 1, schedule.frames[i].number,
                          schedule.frames[i].epoch, period_setting(schedule.frames[i].start));
    foreach (outcomes[i]) begin
      cycle = late ? outcomes[i].meas.beat_late + shift : outcomes[i].meas.beat_cycle;
      if (epoch_end.exists(outcomes[i].epoch) && cycle >= epoch_end[outcomes[i].epoch]) continue;
      model.add_beat(outcomes[i].meas, outcomes[i].epoch, cycle);
    end
    return model;
  endfunction

  // Outcomes of one burst, 0 when none was made
  function int outcomes_of(int for_epoch, int frame, int time_slot, int slot);
    string key;
    key = $sformatf("%0d:%0d/%0d/%0d", for_epoch, frame % 256, time_slot, slot);
    return outcome_count.exists(key) ? outcome_count[key] : 0;
  endfunction

  // Outcomes of a type and cause in the current epoch
  function int count(int kind, int cause);
    int total;
    total = 0;
    foreach (outcomes[i])
    if (outcomes[i].epoch == epoch && outcomes[i].meas.kind == kind &&
          outcomes[i].meas.cause == cause)
      total++;
    return total;
  endfunction
endclass
