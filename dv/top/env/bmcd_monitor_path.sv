// Monitor and report path

// One burst outcome of the monitor model with the cycle of its beat on m_meas_*
class bmcd_monitor_outcome;
  int epoch;
  bmcd_mon_meas meas;
  longint time_stamp;
endclass

// A lane beat on its way to the monitors, with its cycle on the lane output
class bmcd_monitor_beat;
  bmcd_post_beat beat;
  int lane;
  longint cycle;
  longint handed;
endclass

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
  // Erasure runs of plan, first and last active cycle
  longint run_first[$];
  longint run_last[$];
  // Outcomes per burst key with the whole frame number, for the one-outcome rule
  int outcome_count[string];
  // Lane beats without a leave cycle, and beats that came after the model had passed their cycle
  int untimed_inputs;
  int late_inputs;
  int signal_level;
  int uw_threshold;

  function new(bmcd_schedule schedule);
    this.schedule = schedule;
    signal_level = 64;
    uw_threshold = 6;
    contexts = new(BMCD_UNIT_TICKS * 4 * 24, signal_level, uw_threshold);
    epoch = 0;
    frames_seen = 0;
    untimed_inputs = 0;
    late_inputs = 0;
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

  // Reset at an edge starts a new epoch with the register reset values. Contexts still open give
  // no beat, and beats due from the reset on are never sent.
  function void reset(longint edge_index);
    advance(edge_index);
    contexts.drop_open();
    contexts.settle();
    collect();
    pending.delete();
    epoch_end[epoch] = edge_index;
    epoch++;
    contexts = new(contexts.frame_ticks, signal_level, uw_threshold);
    setting_edges.push_back(edge_index);
    setting_values.push_back(4);
  endfunction

  // Erasure run begun or extended, by its first and its last active cycle so far
  function void erasure_run(longint first, longint last);
    if (run_first.size() > 0 && run_first[$] == first) run_last[$] = last;
    else begin
      run_first.push_back(first);
      run_last.push_back(last);
    end
  endfunction

  // Frame starts of the current epoch up to an edge
  function void frame_starts(longint edge_index);
    bmcd_frame frame;
    while (frames_seen < schedule.frames.size() &&
           schedule.frames[frames_seen].start <= edge_index) begin
      frame = schedule.frames[frames_seen];
      frames_seen++;
      if (frame.epoch != epoch) continue;
      contexts.set_frame_length(frame.tag_frame(), frame.plan.frame_ticks());
    end
  endfunction

  // Whole frame number of a beat's 8-bit frame, read by its age from the latest frame started by
  // the beat's cycle. Age 255 is the next frame, whose time slot 0 is issued ahead of its start.
  function int whole_frame(int frame, longint cycle);
    int age;
    for (int i = schedule.frames.size() - 1; i >= 0; i--) begin
      if (schedule.frames[i].epoch != epoch || schedule.frames[i].start > cycle) continue;
      age = (schedule.frames[i].number - frame + 256) % 256;
      return (age == 255) ? schedule.frames[i].number + 1 : schedule.frames[i].number - age;
    end
    return frame;
  endfunction

  // Take every beat the model has put on the stream up to the cycle it has run to, in cycle
  // order. A result is due from its pick on, but it leaves and frees its context only in its
  // own cycle.
  function void collect();
    longint cycles[$];
    bmcd_mon_meas meas;
    bmcd_monitor_outcome outcome;
    string key;
    int number;
    foreach (contexts.due[cycle]) if (cycle <= contexts.now) cycles.push_back(cycle);
    foreach (cycles[i]) begin
      meas = contexts.due_at(cycles[i]);
      if (meas == null) continue;
      void'(contexts.take_expected(meas.key()));
      outcome = new();
      outcome.epoch = epoch;
      outcome.meas = meas;
      outcome.time_stamp = meas.beat_cycle;
      outcomes.push_back(outcome);
      number = whole_frame(meas.frame, meas.beat_cycle);
      key = $sformatf("%0d:%0d/%0d/%0d", epoch, number, meas.time_slot, meas.slot);
      outcome_count[key] = outcome_count.exists(key) ? outcome_count[key] + 1 : 1;
    end
  endfunction

  // Beats of a lane that took its unit at an edge, placed by their cycles on the lane output. An
  // erasure marker of post's erasure queue takes the leave cycle that the post model gives it,
  // as in the demodulator schedules.
  function void put_lane(int l, ref bmcd_post_beat beats[$], input longint handed);
    bmcd_monitor_beat item;
    int at;
    foreach (beats[b]) begin
      if (beats[b].skipped) continue;
      item = new();
      item.beat = beats[b];
      item.lane = l;
      item.cycle = beats[b].leave;
      item.handed = handed;
      if (item.cycle < 0) begin
        untimed_inputs++;
        if (untimed_inputs <= 10)
          $display("ERROR: monitor path: lane beat without a leave cycle: %s", beats[b].describe());
        item.cycle = handed;
      end
      at = pending.size();
      while (at > 0 && (pending[at-1].cycle > item.cycle ||
                        (pending[at-1].cycle == item.cycle && pending[at-1].lane > l)))
      at--;
      pending.insert(at, item);
    end
  endfunction

  // One lane beat into the model, which first runs up to the cycle that evaluates it
  function void feed(bmcd_monitor_beat item);
    if (item.cycle + 1 < contexts.now) begin
      late_inputs++;
      if (late_inputs <= 10)
        $display(
            "ERROR: monitor path: beat of cycle %0d after the model reached cycle %0d: %s",
            item.cycle,
            contexts.now,
            item.beat.describe()
        );
    end
    contexts.advance(item.cycle + 1);
    if (item.beat.marker) void'(contexts.marker(item.beat.desc, item.cycle));
    else
      contexts.sample(item.beat.slot, item.beat.tag, item.beat.on_time, {
                      16'(item.beat.data_q), 16'(item.beat.data_i)}, item.cycle);
    contexts.slot_beat(item.beat.slot, item.cycle);
  endfunction

  // Beats of earlier cycles go into the model. At the end of the run every closed context and
  // queued miss gets its beat, and every open context times out.
  function void advance(longint limit);
    while (pending.size() > 0 && pending[0].cycle < limit) begin
      frame_starts(pending[0].handed);
      feed(pending.pop_front());
    end
    if (limit >= (longint'(1) << 59)) contexts.settle();
    collect();
  endfunction

  // frame_relock closes the open contexts, after the beats of earlier cycles
  function void relock(longint edge_index);
    advance(edge_index);
    frame_starts(edge_index);
    contexts.relock(edge_index);
    collect();
  endfunction

  // Report model fed with the outcomes at their cycles, the frame_start pulses one cycle after
  // each frame start, the erasure runs and the resets
  function bmcd_rpt_model report_model();
    bmcd_rpt_model model;
    longint cycle;
    model = new();
    foreach (epoch_end[e]) model.add_reset(epoch_end[e], e + 1);
    foreach (run_first[i]) model.add_erasure_run(run_first[i], run_last[i]);
    foreach (schedule.frames[i])
    model.add_frame_start(schedule.frames[i].start + 1, schedule.frames[i].number,
                          schedule.frames[i].epoch, period_setting(schedule.frames[i].start));
    foreach (outcomes[i]) begin
      cycle = outcomes[i].meas.beat_cycle;
      if (epoch_end.exists(outcomes[i].epoch) && cycle >= epoch_end[outcomes[i].epoch]) continue;
      model.add_beat(outcomes[i].meas, outcomes[i].epoch, cycle);
    end
    return model;
  endfunction

  // Outcomes of one burst, 0 when none was made
  function int outcomes_of(int for_epoch, int frame, int time_slot, int slot);
    string key;
    key = $sformatf("%0d:%0d/%0d/%0d", for_epoch, frame, time_slot, slot);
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
