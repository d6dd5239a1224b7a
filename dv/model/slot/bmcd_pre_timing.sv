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
endclass

typedef enum int {
  PRE_INPUT_PLAIN,
  PRE_INPUT_ON_TIME,
  PRE_INPUT_OFF_TIME,
  PRE_INPUT_MARKER
} bmcd_pre_input_e;

// Post beat at a lane's input in its leave cycle, kept until the model takes it up
class bmcd_pre_input;
  int slot;
  bmcd_pre_input_e kind;
  longint cycle;
  bmcd_post_beat beat;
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

// One lane of bmcd_pre. It holds the post beats that the model has not yet taken up and decides
// in which cycle each due silence token enters, or that a beat of its slot cancels it.
class bmcd_pre_lane_clock;
  localparam int SLOT_CHANGE = 4;
  localparam int FIRST_CHANGE = 3;
  localparam int DECISION_READY = 33;
  localparam int AT_ONCE_READY = 2;
  localparam int TOKEN_SPACING = 64;
  localparam longint NEVER = longint'(1) << 60;

  bmcd_vv_pulses pulses;
  bmcd_pre_input inputs[$];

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

  // Silence counts
  bit seen[32];
  bit entered[32];
  longint last_beat[32];
  longint last_token;
  longint last_input;
  int tokens_entered;
  int tokens_dropped;

  // Output
  longint out_time;
  longint close_at;
  bmcd_vv_item ordered[$];
  longint ordered_ready[$];
  bmcd_vv_item at_once[$];
  longint at_once_ready[$];

  function new(bmcd_vv_pulses pulses);
    this.pulses = pulses;
    tokens_entered = 0;
    tokens_dropped = 0;
    reset();
  endfunction

  function void reset();
    inputs.delete();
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
    end
    last_token = -NEVER;
    last_input = -NEVER;
    out_time = 0;
    close_at = -1;
    ordered.delete();
    ordered_ready.delete();
    at_once.delete();
    at_once_ready.delete();
  endfunction

  function longint next_cycle();
    return (inputs.size() > 0) ? inputs[0].cycle : NEVER;
  endfunction

  // Keep the inputs in cycle order
  function void add(bmcd_pre_input incoming);
    int at;
    at = inputs.size();
    while (at > 0 && inputs[at-1].cycle > incoming.cycle) at--;
    inputs.insert(at, incoming);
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

  // Take up an input beat after the model has worked on it. The beat restarts the silence count
  // of its slot, which cancels a token that is due but has not entered.
  function void take(bmcd_pre_input incoming);
    longint cycle;
    longint due;
    int s;
    s = incoming.slot % 32;
    cycle = incoming.cycle;
    place_markers(cycle);

    // The beat is in the input register in the next cycle
    due = (seen[s] && !entered[s]) ? pulses.due(last_beat[s]) : -1;
    if (due >= 0 && due <= cycle + 1) tokens_dropped++;
    seen[s] = 1;
    entered[s] = 0;
    if (cycle > last_beat[s]) last_beat[s] = cycle;
    last_input = cycle;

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
      at_once.push_back(incoming.at_once);
      at_once_ready.push_back(cycle + AT_ONCE_READY);
    end
  endfunction

  // First cycle up to a limit in which a due silence token enters, with its slot, or -1
  function longint token_entry(longint limit, output int slot);
    longint due[32];
    longint earliest;
    longint cycle;
    longint found;
    slot = -1;
    earliest = NEVER;

    // The wait or the marker ends only with a later input
    if (waiting != null || markers.size() > 0) return -1;
    foreach (due[s]) begin
      due[s] = NEVER;
      if (!seen[s] || entered[s]) continue;
      found = pulses.due(last_beat[s]);
      due[s] = (found < 0) ? NEVER : found;
      if (due[s] < earliest) earliest = due[s];
    end
    if (earliest >= NEVER) return -1;
    cycle = earliest;
    if (cycle < last_token + TOKEN_SPACING) cycle = last_token + TOKEN_SPACING;
    if (cycle <= last_enter) cycle = last_enter + 1;
    if (cycle <= last_input + 1) cycle = last_input + 2;
    if (cycle > limit) return -1;
    foreach (due[s])
    if (due[s] <= cycle) begin
      slot = s;
      return cycle;
    end
    return -1;
  endfunction

  function void enter_token(longint cycle, bmcd_pre_entry entry);
    entered[entry.slot%32] = 1;
    last_token = cycle;
    tokens_entered++;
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
endclass

// Lane schedules of bmcd_pre and the beats waiting for their cycles in soft
class bmcd_pre_timing;
  bmcd_vv_pulses pulses;
  bmcd_pre_lane_clock lanes[2];
  bmcd_vv_beat held[2][$];
  // Cycle up to which the lanes have run
  longint reached;
  int delivered;
  int untimed;
  // Beats that a reset stopped before they reached soft
  int cut;
  // Inputs that came in behind a cycle the lanes had passed
  int late_inputs;

  function new();
    pulses = new();
    foreach (lanes[l]) lanes[l] = new(pulses);
    reached = 0;
    delivered = 0;
    untimed = 0;
    cut = 0;
    late_inputs = 0;
  endfunction

  function void reset();
    pulses.cycles.delete();
    pulses.total = 0;
    reached = 0;
    foreach (lanes[l]) begin
      lanes[l].reset();
      held[l].delete();
    end
  endfunction

  function void pulse(longint cycle);
    pulses.add(cycle);
  endfunction

  function int tokens_entered();
    return lanes[0].tokens_entered + lanes[1].tokens_entered;
  endfunction

  function int tokens_dropped();
    return lanes[0].tokens_dropped + lanes[1].tokens_dropped;
  endfunction

  function void add_input(bmcd_pre_input incoming);
    if (incoming.cycle < reached) late_inputs++;
    lanes[incoming.slot/32].add(incoming);
  endfunction

  function void hold(bmcd_vv_beat beat);
    held[beat.slot/32].push_back(beat);
  endfunction

  // Earliest input cycle in soft of a beat not yet handed out
  function longint floor(longint limit);
    longint earliest;
    earliest = limit;
    foreach (held[l])
    foreach (held[l][i])
    if (held[l][i].timing != null && held[l][i].timing.sent &&
        held[l][i].timing.time_first + held[l][i].after < earliest)
      earliest = held[l][i].timing.time_first + held[l][i].after;
    return earliest;
  endfunction

  // Beats whose cycles in soft are known, in the order the model made them in each lane. At a
  // reset the beats that would reach soft after it are dropped.
  function void timed_beats(ref bmcd_vv_beat out[$], input bit at_reset);
    bmcd_vv_beat beat;
    bmcd_vv_item item;
    foreach (held[l])
    while (held[l].size() > 0) begin
      beat = held[l][0];
      item = beat.timing;
      if (!at_reset && item != null && !item.sent) break;
      void'(held[l].pop_front());
      if (item == null) begin
        untimed++;
        beat.time_first = beat.made;
      end else if (at_reset && (!item.sent || item.time_first + beat.after >= reached)) begin
        cut++;
        continue;
      end else beat.time_first = item.time_first + beat.after;
      beat.time_last = beat.time_first;
      delivered++;
      out.push_back(beat);
    end
  endfunction
endclass
