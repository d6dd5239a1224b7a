// Monitor and report path

// One burst outcome of the monitor model with its model time
class bmcd_monitor_outcome;
  int epoch;
  bmcd_mon_meas meas;
  longint time_stamp;
  bit loose;
endclass

// Cycles from a unit's hand-over to the middle of its beats and their results
localparam int MONITOR_BEAT_DELAY = 400;
// Units handed over this close before a re-lock pulse may see it in mid-unit
localparam int MONITOR_RELOCK_REACH = 500;

class bmcd_monitor_path;
  bmcd_schedule schedule;
  bmcd_mon_model contexts;
  bmcd_rpt_model reports;
  bmcd_monitor_outcome outcomes[$];
  int epoch;
  int frames_seen;
  longint relock_edges[$];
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
    reports = new();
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
    epoch_end[epoch] = edge_index;
    epoch++;
    contexts = new(contexts.frame_ticks, signal_level, uw_threshold);
    reports.reset(epoch);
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
      reports.frame_start(frame.start, frame.number, period_setting(frame.start));
      contexts.frame_ticks = frame.plan.frame_ticks();
    end
  endfunction

  function bit near_relock(longint edge_index);
    foreach (relock_edges[i])
    if (relock_edges[i] >= edge_index && relock_edges[i] < edge_index + MONITOR_RELOCK_REACH)
      return 1;
    return 0;
  endfunction

  // Take every result the model has made, which frees its context
  function void collect(longint time_stamp, bit loose);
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
      outcome.loose = loose;
      outcomes.push_back(outcome);
      key = $sformatf("%0d:%0d/%0d/%0d", epoch, meas.frame, meas.time_slot, meas.slot);
      outcome_count[key] = outcome_count.exists(key) ? outcome_count[key] + 1 : 1;
      reports.put(meas, time_stamp, loose);
    end
  endfunction

  // Beats of one unit in lane order, lane 0 first within each step
  function void put_lanes(ref bmcd_post_beat lanes[2][$], longint edge_index);
    bmcd_post_beat beat;
    longint time_stamp;
    bit loose;
    int index[2];
    frame_starts(edge_index);
    time_stamp = edge_index + MONITOR_BEAT_DELAY;
    loose = near_relock(edge_index);
    index = '{0, 0};
    while (index[0] < lanes[0].size() || index[1] < lanes[1].size()) begin
      for (int l = 0; l < 2; l++) begin
        if (index[l] >= lanes[l].size()) continue;
        beat = lanes[l][index[l]];
        index[l]++;
        if (beat.marker) void'(contexts.marker(beat.desc, time_stamp));
        else
          contexts.sample(beat.slot, beat.tag, beat.on_time, {16'(beat.data_q), 16'(beat.data_i)},
                          time_stamp);
        collect(time_stamp, loose);
      end
    end
  endfunction

  // frame_relock closes every open context with cause relock
  function void relock(longint edge_index);
    frame_starts(edge_index);
    relock_edges.push_back(edge_index);
    contexts.relock(edge_index);
    collect(edge_index + 30, 0);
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
