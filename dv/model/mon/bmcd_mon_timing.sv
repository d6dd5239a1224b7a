// Measurement stream timing

class bmcd_mon_timing;
  // Cycles from the last job of a context to its result beat
  static int RESULT_DELAY = 21;
  // Least spacing of misses leaving the miss queue
  static int MISS_SPACING = 4;

  // Keep a list in ready order, and in the order of arrival among equals
  static function void insert(ref bmcd_mon_meas list[$], input bmcd_mon_meas beat, input bit late);
    int at;
    at = list.size();
    while (at > 0 && ready_of(list[at-1], late) > ready_of(beat, late)) at--;
    list.insert(at, beat);
  endfunction

  static function longint ready_of(bmcd_mon_meas beat, bit late);
    return late ? beat.ready_late : beat.ready;
  endfunction

  static function void set_beat(bmcd_mon_meas beat, bit late, longint cycle);
    if (late) beat.beat_late = cycle;
    else beat.beat_cycle = cycle;
  endfunction

  // Give every beat of one reset epoch its cycle on m_meas_*, at the earliest or the latest
  // reading of its ready cycle. Closed contexts are served in increasing context order, each
  // issuing its jobs in consecutive cycles, and the misses leave in order, in cycles without a
  // result and at least four cycles apart.
  static function void schedule(bmcd_mon_meas beats[$], bit late);
    bmcd_mon_meas results[$];
    bmcd_mon_meas misses[$];
    bit result_cycle[longint];
    bit served[int];
    longint issue;
    longint leave;
    int pick;

    foreach (beats[i]) begin
      if (beats[i].context_index >= 0) insert(results, beats[i], late);
      else insert(misses, beats[i], late);
    end

    // Job issue, one context at a time
    issue = (results.size() > 0) ? ready_of(results[0], late) : 0;
    while (served.size() < results.size()) begin
      pick = -1;
      foreach (results[i]) begin
        if (served.exists(i) || ready_of(results[i], late) > issue) continue;
        if (pick < 0 || results[i].context_index < results[pick].context_index) pick = i;
      end
      if (pick < 0) begin
        foreach (results[i])
        if (!served.exists(
                i
            ) && (pick < 0 || ready_of(
                results[i], late
            ) < ready_of(
                results[pick], late
            )))
          pick = i;
        issue = ready_of(results[pick], late);
        continue;
      end
      served[pick] = 1;
      set_beat(results[pick], late, issue + results[pick].jobs - 1 + RESULT_DELAY);
      result_cycle[issue+results[pick].jobs-1+RESULT_DELAY] = 1;
      issue += results[pick].jobs;
    end

    // Misses in cycles the results leave free
    leave = -MISS_SPACING;
    foreach (misses[i]) begin
      leave = (ready_of(misses[i], late) > leave + MISS_SPACING) ? ready_of(misses[i], late) :
          leave + MISS_SPACING;
      while (result_cycle.exists(leave)) leave++;
      set_beat(misses[i], late, leave);
    end
  endfunction
endclass
