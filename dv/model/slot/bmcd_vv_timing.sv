// Demodulator beat schedule

typedef class bmcd_vv_beat;

// A beat that the demodulator makes, with the leave cycles that the lane schedules give it
class bmcd_vv_item;
  // A close beat follows this decision
  bit closes;
  bit unknown;
  int sent;
  longint time_first;
  longint time_last;

  function new();
    closes = 0;
    unknown = 0;
    sent = 0;
    time_first = longint'(1) << 60;
    time_last = -1;
  endfunction

  function void note(longint cycle);
    sent++;
    if (cycle < time_first) time_first = cycle;
    if (cycle > time_last) time_last = cycle;
  endfunction
endclass

// Token of a lane's symbol queue, with the beats made in its work cycles
class bmcd_vv_token;
  int slot;
  int work;
  int offset[$];
  bmcd_vv_item made[$];

  function new(int slot);
    this.slot = slot;
    work = 0;
  endfunction

  function void add(bmcd_vv_item item, int at);
    made.push_back(item);
    offset.push_back(at);
  endfunction

  // Every beat of a token that never ran gets no time
  function void void_items();
    foreach (made[i]) made[i].unknown = 1;
  endfunction
endclass

// Beat at a lane's input. Post places it at cycle first after the hand-over's lane delay, or
// somewhere from first to last when the lane schedule does not place it.
class bmcd_vv_input;
  int slot;
  longint first;
  longint last;
  bmcd_vv_token token;
  bmcd_vv_item at_once;
endclass

// unit_start pulses as the demodulator sees them
class bmcd_vv_pulses;
  longint cycles[$];
  longint total;

  function new();
    total = 0;
  endfunction

  function void add(longint cycle);
    cycles.push_back(cycle);
    total++;
    while (cycles.size() > 64) void'(cycles.pop_front());
  endfunction

  // Cycle from which a slot whose last beat came in a cycle has its silence token due, or -1
  // while too few pulses have come
  function longint due(longint beat);
    int first;
    first = -1;
    foreach (cycles[i])
    if (cycles[i] >= beat + 2) begin
      first = i;
      break;
    end
    if (first < 0 || first + 15 >= cycles.size()) return -1;
    return cycles[first+15] + 1;
  endfunction
endclass

// One lane of the demodulator under one lane delay. The late variant places every beat that
// post does not schedule at the end of its window and lets it hold back silence tokens, the
// early one at the start of its window without holding anything back.
class bmcd_vv_lane_clock;
  localparam int TOKEN_READY = 18;
  localparam int SILENCE_READY = 17;
  localparam int SLOT_CHANGE = 5;
  localparam int FIRST_CHANGE = 4;
  localparam int DECISION_LEAVE = 30;
  localparam int AT_ONCE_LEAVE = 3;
  localparam int TOKEN_SPACING = 64;
  // Erase beats made at once that one such beat can wait behind
  localparam int AT_ONCE_WAIT = 64;
  localparam longint NEVER = longint'(1) << 60;

  int delay;
  bit late;
  bmcd_vv_pulses pulses;
  int cursor;

  // Symbol queue
  bit fresh;
  int loaded;
  longint last_end;
  longint served_ready[$];
  longint served_end[$];

  // Silence counts and tokens
  bit seen[32];
  bit entered[32];
  longint last_beat[32];
  bmcd_vv_token requests[32];
  int pending;
  longint due_cache[32];
  longint due_total[32];
  longint last_entry;
  longint beat_cycles[$];
  longint busy_first[$];
  longint busy_last[$];

  // Output
  longint out_time;
  longint close_at;
  bmcd_vv_item ordered[$];
  longint ordered_ready[$];
  bmcd_vv_item at_once[$];
  longint at_once_ready[$];

  function new(int delay, bit late, bmcd_vv_pulses pulses);
    this.delay  = delay;
    this.late   = late;
    this.pulses = pulses;
    reset();
  endfunction

  function void reset();
    cursor = 0;
    fresh = 1;
    loaded = -1;
    last_end = 0;
    served_ready.delete();
    served_end.delete();
    foreach (seen[s]) begin
      seen[s] = 0;
      entered[s] = 0;
      last_beat[s] = 0;
      requests[s] = null;
      due_total[s] = -1;
    end
    pending = 0;
    last_entry = -NEVER;
    beat_cycles.delete();
    busy_first.delete();
    busy_last.delete();
    out_time = 0;
    close_at = -1;
    ordered.delete();
    ordered_ready.delete();
    at_once.delete();
    at_once_ready.delete();
  endfunction

  // Cycle in which the lane's queue takes up an input
  function longint arrival(bmcd_vv_input incoming);
    return incoming.first + delay;
  endfunction

  // Serve one token ready in cycle ready
  function void serve(longint ready, bmcd_vv_token token);
    longint start;
    longint begin_cycle;
    if (fresh) begin
      begin_cycle = ready + FIRST_CHANGE;
      fresh = 0;
    end else begin
      start = (ready > last_end + 1) ? ready : last_end + 1;
      begin_cycle = start + ((token.slot == loaded) ? 0 : SLOT_CHANGE);
    end
    loaded   = token.slot;
    last_end = begin_cycle + token.work - 1;
    served_ready.push_back(ready);
    served_end.push_back(last_end);
    while (served_ready.size() > 512) begin
      void'(served_ready.pop_front());
      void'(served_end.pop_front());
    end
    foreach (token.made[i]) begin
      ordered.push_back(token.made[i]);
      ordered_ready.push_back(begin_cycle + token.offset[i] + DECISION_LEAVE);
    end
  endfunction

  // Take up one input beat in its cycle
  function void take(bmcd_vv_input incoming);
    longint cycle;
    longint restart;
    int s;
    s = incoming.slot % 32;
    cycle = arrival(incoming);
    restart = late ? incoming.last + delay : cycle;

    // A beat of a slot drops its silence token if the token has not entered yet
    if (requests[s] != null) begin
      requests[s].void_items();
      requests[s] = null;
      pending--;
    end
    seen[s] = 1;
    entered[s] = 0;
    if (restart > last_beat[s]) last_beat[s] = restart;
    due_total[s] = -1;

    if (incoming.first == incoming.last) beat_cycles.push_back(cycle);
    else if (late) begin
      busy_first.push_back(cycle);
      busy_last.push_back(incoming.last + delay);
    end
    while (beat_cycles.size() > 1024) void'(beat_cycles.pop_front());
    while (busy_first.size() > 256) begin
      void'(busy_first.pop_front());
      void'(busy_last.pop_front());
    end

    if (incoming.token != null) serve(cycle + TOKEN_READY, incoming.token);
    if (incoming.at_once != null) begin
      if (incoming.first == incoming.last) begin
        at_once.push_back(incoming.at_once);
        at_once_ready.push_back(cycle + AT_ONCE_LEAVE);
      end else if (late)
        incoming.at_once.note(incoming.last + delay + AT_ONCE_LEAVE + AT_ONCE_WAIT);
      else incoming.at_once.note(cycle + AT_ONCE_LEAVE);
    end
  endfunction

  // A silence token that the model placed for a slot
  function void request(bmcd_vv_token token);
    int s;
    s = token.slot % 32;
    if (requests[s] != null) requests[s].void_items();
    else pending++;
    requests[s] = token;
  endfunction

  function bit lane_beat(longint cycle);
    for (int i = beat_cycles.size() - 1; i >= 0; i--) begin
      if (beat_cycles[i] == cycle) return 1;
      if (beat_cycles[i] < cycle) break;
    end
    foreach (busy_first[i]) if (cycle >= busy_first[i] && cycle <= busy_last[i]) return 1;
    return 0;
  endfunction

  // Last work cycle of the tokens ready by a cycle
  function longint finished_by(longint ready);
    for (int i = served_ready.size() - 1; i >= 0; i--)
    if (served_ready[i] <= ready) return served_end[i];
    return -NEVER;
  endfunction

  // Due cycle of a slot's silence token, NEVER while not yet known, or -1 when none is due
  function longint due_of(int s);
    longint cycle;
    if (!seen[s] || entered[s]) return -1;
    if (due_total[s] == pulses.total || (due_total[s] >= 0 && due_cache[s] < NEVER))
      return due_cache[s];
    cycle = pulses.due(last_beat[s]);
    due_cache[s] = (cycle < 0) ? NEVER : cycle;
    due_total[s] = pulses.total;
    return due_cache[s];
  endfunction

  // First cycle up to a limit in which a due silence token enters, with its slot, or -1
  function longint entry(longint limit, output int slot);
    longint due[32];
    longint earliest;
    longint cycle;
    longint finish;
    slot = -1;
    earliest = NEVER;
    if (pending == 0) return -1;
    foreach (requests[s]) begin
      due[s] = NEVER;
      if (requests[s] == null) continue;
      due[s] = due_of(s);
      if (due[s] < 0) begin
        // No token can come for this slot
        requests[s].void_items();
        requests[s] = null;
        pending--;
        due[s] = NEVER;
        continue;
      end
      if (due[s] < earliest) earliest = due[s];
    end
    if (earliest >= NEVER) return -1;
    cycle = earliest;
    if (cycle < last_entry + TOKEN_SPACING) cycle = last_entry + TOKEN_SPACING;
    while (cycle <= limit) begin
      if (lane_beat(cycle - 1)) begin
        cycle++;
        continue;
      end
      finish = finished_by(cycle + 1);
      if (finish >= cycle) begin
        cycle = finish + 1;
        continue;
      end
      foreach (due[s])
      if (due[s] <= cycle) begin
        slot = s;
        return cycle;
      end
      cycle++;
    end
    return -1;
  endfunction

  function void enter(longint cycle, int s);
    bmcd_vv_token token;
    token = requests[s];
    requests[s] = null;
    pending--;
    entered[s] = 1;
    last_entry = cycle;
    serve(cycle + SILENCE_READY, token);
  endfunction

  // Beats leave one a cycle: a close first, then an erase made at once, then the oldest decision
  function void run_output(longint limit);
    longint next;
    while (out_time < limit) begin
      if (close_at == out_time) begin
        close_at = -1;
        out_time++;
        continue;
      end
      if (at_once.size() > 0 && at_once_ready[0] <= out_time) begin
        at_once.pop_front().note(out_time);
        void'(at_once_ready.pop_front());
        out_time++;
        continue;
      end
      if (ordered.size() > 0 && ordered_ready[0] <= out_time) begin
        if (ordered[0].closes) close_at = out_time + 1;
        ordered.pop_front().note(out_time);
        void'(ordered_ready.pop_front());
        out_time++;
        continue;
      end

      // Skip the idle cycles
      next = limit;
      if (close_at >= 0 && close_at < next) next = close_at;
      if (at_once.size() > 0 && at_once_ready[0] < next) next = at_once_ready[0];
      if (ordered.size() > 0 && ordered_ready[0] < next) next = ordered_ready[0];
      out_time = (next > out_time) ? next : out_time + 1;
    end
  endfunction

  // Everything the lane does before a cycle, given every input before it
  function void advance(ref bmcd_vv_input inputs[$], longint limit);
    longint next;
    longint cycle;
    int slot;
    forever begin
      next  = (cursor < inputs.size()) ? arrival(inputs[cursor]) : NEVER;
      cycle = entry(((next < limit - 1) ? next : limit - 1), slot);
      if (cycle >= 0) begin
        enter(cycle, slot);
        continue;
      end
      if (next >= limit) break;
      take(inputs[cursor]);
      cursor++;
    end
    run_output(limit);
  endfunction
endclass

// Lane schedules of the demodulator under every lane delay, and the beats waiting for their times
class bmcd_vv_timing;
  localparam longint NEVER = longint'(1) << 60;
  int min_delay;
  int max_delay;
  bmcd_vv_pulses pulses;
  bmcd_vv_input inputs[2][$];
  bmcd_vv_lane_clock clocks[2][$];
  bmcd_vv_beat held[2][$];
  // Windows of the erase beats made at once whose input post does not schedule
  longint loose_first[2][$];
  longint loose_last[2][$];
  int untimed;
  int delivered;
  // Inputs that came in behind a cycle a schedule had passed, and were moved up to it
  int late_inputs;

  function new(int min_delay, int max_delay);
    this.min_delay = min_delay;
    this.max_delay = max_delay;
    pulses = new();
    foreach (clocks[l])
      for (int late = 0; late < 2; late++)
        for (int d = min_delay; d <= max_delay; d++) begin
          bmcd_vv_lane_clock clock;
          clock = new(d, late, pulses);
          clocks[l].push_back(clock);
        end
    untimed = 0;
    delivered = 0;
    late_inputs = 0;
  endfunction

  function void reset();
    pulses.cycles.delete();
    pulses.total = 0;
    foreach (inputs[l]) begin
      inputs[l].delete();
      held[l].delete();
      loose_first[l].delete();
      loose_last[l].delete();
      foreach (clocks[l][c]) clocks[l][c].reset();
    end
  endfunction

  function void pulse(longint cycle);
    pulses.add(cycle);
  endfunction

  // Inputs are kept in the order of their first cycle. An erasure marker can come in later than
  // the beats after it, but never behind a cycle that a schedule has passed.
  function void add_input(bmcd_vv_input incoming);
    int l;
    int at;
    int lowest;
    l = incoming.slot / 32;
    at = inputs[l].size();
    while (at > 0 && inputs[l][at-1].first > incoming.first) at--;
    lowest = 0;
    foreach (clocks[l][c]) if (clocks[l][c].cursor > lowest) lowest = clocks[l][c].cursor;
    if (at < lowest) begin
      late_inputs++;
      at = lowest;
      if (at > 0 && incoming.first < inputs[l][at-1].first) incoming.first = inputs[l][at-1].first;
      if (incoming.last < incoming.first) incoming.last = incoming.first;
    end
    inputs[l].insert(at, incoming);
    if (incoming.at_once != null && incoming.first != incoming.last) begin
      loose_first[l].push_back(incoming.first + min_delay + bmcd_vv_lane_clock::AT_ONCE_LEAVE);
      loose_last[l].push_back(incoming.last + max_delay + bmcd_vv_lane_clock::AT_ONCE_LEAVE +
                              bmcd_vv_lane_clock::AT_ONCE_WAIT);
    end
  endfunction

  function void request(bmcd_vv_token token);
    foreach (clocks[token.slot/32][c]) clocks[token.slot/32][c].request(token);
  endfunction

  function void hold(bmcd_vv_beat beat);
    held[beat.slot/32].push_back(beat);
  endfunction

  // Run every lane schedule up to a cycle before which all input is known
  function void advance(longint limit);
    int passed;
    foreach (clocks[l]) begin
      foreach (clocks[l][c]) clocks[l][c].advance(inputs[l], limit);

      // Drop the inputs that every schedule has taken up
      passed = inputs[l].size();
      foreach (clocks[l][c]) if (clocks[l][c].cursor < passed) passed = clocks[l][c].cursor;
      if (passed > 0) begin
        inputs[l] = inputs[l][passed:$];
        foreach (clocks[l][c]) clocks[l][c].cursor -= passed;
      end
      while (loose_last[l].size() > 0 && loose_last[l][0] < limit - 4096) begin
        void'(loose_first[l].pop_front());
        void'(loose_last[l].pop_front());
      end
    end
  endfunction

  // Earliest leave cycle of a beat not yet handed out, which is at least the limit for a beat
  // that no lane schedule has sent
  function longint floor(longint limit);
    longint earliest;
    earliest = limit;
    foreach (held[l])
      foreach (held[l][i])
        if (held[l][i].timing != null && held[l][i].timing.sent > 0 &&
            held[l][i].timing.time_first + held[l][i].after < earliest)
          earliest = held[l][i].timing.time_first + held[l][i].after;
    return earliest;
  endfunction

  function bit timed(bmcd_vv_item item);
    return item == null || item.unknown || item.sent >= clocks[0].size();
  endfunction

  // Erase beats made at once with unplaced inputs may each hold back one later beat of the lane
  function longint widened(int l, longint first, longint last);
    int count;
    int previous;
    count = 0;
    do begin
      previous = count;
      count = 0;
      foreach (loose_first[l][i])
      if (loose_first[l][i] <= last + previous && loose_last[l][i] >= first - 512) count++;
    end while (count != previous);
    return last + count;
  endfunction

  // Beats whose times are known, in the order the model made them in each lane
  function void timed_beats(ref bmcd_vv_beat out[$], input bit all);
    bmcd_vv_beat beat;
    bmcd_vv_item item;
    foreach (held[l])
    while (held[l].size() > 0) begin
      beat = held[l][0];
      item = beat.timing;
      if (!all && !timed(item)) break;
      void'(held[l].pop_front());
      if (item == null || item.unknown || item.sent < clocks[0].size()) begin
        // No lane schedule placed the beat, so it may leave at any time from its making
        beat.time_first = (item != null && item.sent > 0) ? item.time_first : beat.made;
        beat.time_last  = NEVER;
        if (beat.kind != BMCD_VV_ERASE) untimed++;
      end else begin
        beat.time_first = item.time_first + beat.after;
        beat.time_last  = widened(l, item.time_first, item.time_last) + beat.after;
      end
      delivered++;
      out.push_back(beat);
    end
  endfunction
endclass
