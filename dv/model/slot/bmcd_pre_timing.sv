// Build A demodulator beat schedule

// Entry of a lane's queue (pair, opening or abort marker, silence token) with the beats made in
// its processing cycles, counted from the first
class bmcd_pre_entry;
  int slot;
  bit token;
  int extra;
  int offset[$];
  bmcd_vv_item made[$];

  function new(int slot, bit token = 0);
    this.slot = slot;
    this.token = token;
    extra = 0;
  endfunction

  // Beat made in the current processing cycle
  function bmcd_vv_item make();
    bmcd_vv_item item;
    item = new();
    made.push_back(item);
    offset.push_back(extra);
    return item;
  endfunction

  // Processing cycle that does not let the entry leave the head
  function void again();
    extra++;
  endfunction

  function void void_items();
    foreach (made[i]) made[i].unknown = 1;
  endfunction
endclass

typedef enum int {
  PRE_INPUT_PLAIN,
  PRE_INPUT_ON_TIME,
  PRE_INPUT_OFF_TIME,
  PRE_INPUT_MARKER
} bmcd_pre_input_e;

// Post beat at a lane's input, in cycle first, or somewhere from first to last when the lane
// schedule of post does not place it
class bmcd_pre_input;
  int slot;
  bmcd_pre_input_e kind;
  longint first;
  longint last;
  // Pair of an on-time sample, entry of an opening or abort marker, erase made at once
  bmcd_pre_entry entry;
  bmcd_vv_item at_once;

  function new(int slot, bmcd_pre_input_e kind);
    this.slot = slot;
    this.kind = kind;
    entry = null;
    at_once = null;
  endfunction
endclass

// One lane of bmcd_pre. The late variant places every beat that post does not schedule at the
// end of its window and lets it hold back silence tokens, the early one at the start.
class bmcd_pre_lane_clock;
  localparam int SLOT_CHANGE = 4;
  localparam int FIRST_CHANGE = 3;
  localparam int DECISION_READY = 33;
  localparam int AT_ONCE_READY = 2;
  localparam int TOKEN_SPACING = 64;
  // Erase beats made at once that one such beat can wait behind
  localparam int AT_ONCE_WAIT = 64;
  localparam longint NEVER = longint'(1) << 60;

  bit late;
  bmcd_vv_pulses pulses;
  int cursor;

  // Input register and queue entry
  bmcd_pre_entry waiting;
  int waiting_slot;
  longint pair_enters;
  bmcd_pre_entry markers[$];
  longint marker_earliest[$];
  longint last_enter;

  // Head of the queue
  bit fresh;
  int active;
  longint last_leave;

  // Silence counts and tokens
  bit seen[32];
  bit entered[32];
  longint last_beat[32];
  bmcd_pre_entry requests[32];
  int pending;
  longint last_token;
  longint last_input;
  longint taken_until;
  longint busy_first[$];
  longint busy_last[$];

  // Output
  longint out_time;
  longint close_at;
  bmcd_vv_item ordered[$];
  longint ordered_ready[$];
  bmcd_vv_item at_once[$];
  longint at_once_ready[$];

  function new(bit late, bmcd_vv_pulses pulses);
    this.late   = late;
    this.pulses = pulses;
    reset();
  endfunction

  function void reset();
    cursor = 0;
    waiting = null;
    waiting_slot = -1;
    pair_enters = -NEVER;
    markers.delete();
    marker_earliest.delete();
    last_enter = -NEVER;
    fresh = 1;
    active = -1;
    last_leave = -NEVER;
    foreach (seen[s]) begin
      seen[s] = 0;
      entered[s] = 0;
      last_beat[s] = 0;
      requests[s] = null;
    end
    pending = 0;
    last_token = -NEVER;
    last_input = -NEVER;
    taken_until = -NEVER;
    busy_first.delete();
    busy_last.delete();
    out_time = 0;
    close_at = -1;
    ordered.delete();
    ordered_ready.delete();
    at_once.delete();
    at_once_ready.delete();
  endfunction

  // An entry enters the queue in a cycle and is processed once it reaches the head
  function void enter(bmcd_pre_entry entry, longint cycle);
    longint head;
    longint first;
    last_enter = cycle;
    head = (cycle + 1 > last_leave + 1) ? cycle + 1 : last_leave + 1;
    if (fresh) first = head + FIRST_CHANGE;
    else first = head + ((entry.slot == active) ? 0 : SLOT_CHANGE);
    fresh = 0;
    active = entry.slot;
    last_leave = first + entry.extra;
    foreach (entry.made[i]) begin
      ordered.push_back(entry.made[i]);
      ordered_ready.push_back(first + entry.offset[i] + DECISION_READY);
    end
  endfunction

  // Waiting markers enter in cycles without a pair entering, up to a cycle
  function void place_markers(longint limit);
    longint cycle;
    while (markers.size() > 0) begin
      cycle = marker_earliest[0];
      if (cycle <= last_enter) cycle = last_enter + 1;
      if (cycle == pair_enters) cycle++;
      if (cycle > limit) return;
      enter(markers.pop_front(), cycle);
      void'(marker_earliest.pop_front());
    end
  endfunction

  // Take up one input beat in its cycle
  function void take(bmcd_pre_input incoming);
    longint cycle;
    longint restart;
    int s;
    s = incoming.slot % 32;
    cycle = late ? incoming.last : incoming.first;
    restart = cycle;
    place_markers(cycle);
    taken_until = cycle;

    // A beat of a slot drops its silence token if the token has not entered yet
    if (requests[s] != null) begin
      requests[s].void_items();
      requests[s] = null;
      pending--;
    end
    seen[s] = 1;
    entered[s] = 0;
    if (restart > last_beat[s]) last_beat[s] = restart;
    if (incoming.first == incoming.last) last_input = cycle;
    else if (late) begin
      busy_first.push_back(incoming.first);
      busy_last.push_back(incoming.last);
      while (busy_first.size() > 256) begin
        void'(busy_first.pop_front());
        void'(busy_last.pop_front());
      end
    end

    // A waiting on-time sample enters as a pair in the cycle after the beat that ends the wait
    if (waiting != null &&
        ((incoming.kind == PRE_INPUT_OFF_TIME && incoming.slot == waiting_slot) ||
         incoming.kind == PRE_INPUT_ON_TIME || incoming.kind == PRE_INPUT_MARKER)) begin
      pair_enters = cycle + 1;
      enter(waiting, cycle + 1);
      waiting = null;
    end
    if (incoming.kind == PRE_INPUT_ON_TIME) begin
      waiting = incoming.entry;
      waiting_slot = incoming.slot;
    end
    if (incoming.kind == PRE_INPUT_MARKER) begin
      markers.push_back(incoming.entry);
      marker_earliest.push_back(cycle + 1);
    end

    if (incoming.at_once != null) begin
      if (incoming.first == incoming.last) begin
        at_once.push_back(incoming.at_once);
        at_once_ready.push_back(cycle + AT_ONCE_READY);
      end else if (late) incoming.at_once.note(cycle + AT_ONCE_READY + AT_ONCE_WAIT + 1);
      else incoming.at_once.note(cycle + AT_ONCE_READY + 1);
    end
  endfunction

  // A silence token that the model placed for a slot
  function void request(bmcd_pre_entry entry);
    int s;
    s = entry.slot % 32;
    if (requests[s] != null) requests[s].void_items();
    else pending++;
    requests[s] = entry;
  endfunction

  function bit input_busy(longint cycle);
    if (last_input == cycle) return 1;
    foreach (busy_first[i]) if (cycle >= busy_first[i] && cycle <= busy_last[i]) return 1;
    return 0;
  endfunction

  // First cycle up to a limit in which a due silence token enters, with its slot, or -1
  function longint token_entry(longint limit, output int slot);
    longint due[32];
    longint earliest;
    longint cycle;
    longint found;
    slot = -1;
    earliest = NEVER;
    if (pending == 0) return -1;
    foreach (requests[s]) begin
      due[s] = NEVER;
      if (requests[s] == null) continue;
      if (!seen[s] || entered[s]) begin
        requests[s].void_items();
        requests[s] = null;
        pending--;
        continue;
      end
      found = pulses.due(last_beat[s]);
      due[s] = (found < 0) ? NEVER : found;
      if (due[s] < earliest) earliest = due[s];
    end
    if (earliest >= NEVER) return -1;
    cycle = earliest;
    if (cycle < last_token + TOKEN_SPACING) cycle = last_token + TOKEN_SPACING;
    if (cycle <= last_enter) cycle = last_enter + 1;
    if (cycle <= taken_until) cycle = taken_until + 1;
    while (cycle <= limit) begin
      if (input_busy(cycle - 1) || waiting != null || markers.size() > 0) begin
        // The wait or the marker ends only with a later input
        if (waiting != null || markers.size() > 0) return -1;
        cycle++;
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

  function void enter_token(longint cycle, int s);
    bmcd_pre_entry entry;
    entry = requests[s];
    requests[s] = null;
    pending--;
    entered[s] = 1;
    last_token = cycle;
    enter(entry, cycle);
  endfunction

  // The output chooses a close, then an erase made at once, then the oldest ordered beat, and
  // the chosen beat reaches soft in the next cycle
  function void run_output(longint limit);
    longint next;
    while (out_time < limit) begin
      if (close_at == out_time) begin
        close_at = -1;
        out_time++;
        continue;
      end
      if (at_once.size() > 0 && at_once_ready[0] <= out_time) begin
        at_once.pop_front().note(out_time + 1);
        void'(at_once_ready.pop_front());
        out_time++;
        continue;
      end
      if (ordered.size() > 0 && ordered_ready[0] <= out_time) begin
        if (ordered[0].closes) close_at = out_time + 1;
        ordered.pop_front().note(out_time + 1);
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
  function void advance(ref bmcd_pre_input inputs[$], longint limit);
    longint next;
    longint cycle;
    int slot;
    forever begin
      next = (cursor < inputs.size()) ? (late ? inputs[cursor].last : inputs[cursor].first) : NEVER;
      place_markers(((next < limit) ? next : limit) - 1);
      cycle = token_entry(((next < limit - 1) ? next : limit - 1), slot);
      if (cycle >= 0) begin
        enter_token(cycle, slot);
        continue;
      end
      if (next >= limit) break;
      take(inputs[cursor]);
      cursor++;
    end
    place_markers(limit - 1);
    run_output(limit - 1);
  endfunction
endclass

// Lane schedules of bmcd_pre, early and late, and the beats waiting for their times
class bmcd_pre_timing;
  localparam longint NEVER = longint'(1) << 60;
  bmcd_vv_pulses pulses;
  bmcd_pre_input inputs[2][$];
  bmcd_pre_lane_clock clocks[2][2];
  bmcd_vv_beat held[2][$];
  // Windows of the erase beats made at once whose input post does not schedule
  longint loose_first[2][$];
  longint loose_last[2][$];
  int untimed;
  int delivered;
  int late_inputs;

  function new();
    pulses = new();
    foreach (clocks[l, late]) clocks[l][late] = new(late, pulses);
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

  // Inputs are kept in the order of their first cycle, and never behind a cycle that a
  // schedule has passed
  function void add_input(bmcd_pre_input incoming);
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
      loose_first[l].push_back(incoming.first + bmcd_pre_lane_clock::AT_ONCE_READY + 1);
      loose_last[l].push_back(incoming.last + bmcd_pre_lane_clock::AT_ONCE_READY + 1 +
                              bmcd_pre_lane_clock::AT_ONCE_WAIT);
    end
  endfunction

  function void request(bmcd_pre_entry entry);
    foreach (clocks[entry.slot/32][c]) clocks[entry.slot/32][c].request(entry);
  endfunction

  function void hold(bmcd_vv_beat beat);
    held[beat.slot/32].push_back(beat);
  endfunction

  function void advance(longint limit);
    int passed;
    foreach (clocks[l]) begin
      foreach (clocks[l][c]) clocks[l][c].advance(inputs[l], limit);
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

  // Earliest input cycle in soft of a beat not yet handed out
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
    return item == null || item.unknown || item.sent >= 2;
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
        if (item == null || item.unknown || item.sent < 2) begin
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
