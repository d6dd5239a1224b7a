// Demodulator beat schedule

typedef class bmcd_vv_beat;

// A decision or erase beat of the demodulator with the cycle in which its lane sends it
class bmcd_vv_item;
  // A close beat follows this decision
  bit closes;
  bit sent;
  longint time_first;

  function new();
    closes = 0;
    sent = 0;
    time_first = longint'(1) << 60;
  endfunction

  function void note(longint cycle);
    sent = 1;
    time_first = cycle;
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
endclass

// Post beat at a lane's input in its leave cycle, kept until the model takes it up
class bmcd_vv_input;
  int slot;
  longint cycle;
  bmcd_post_beat beat;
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

// One lane of the demodulator. It holds the post beats that the model has not yet taken up and
// decides in which cycle each due silence token enters, or that a beat of its slot drops it.
class bmcd_vv_lane_clock;
  localparam int TOKEN_READY = 18;
  localparam int SILENCE_READY = 17;
  localparam int SLOT_CHANGE = 5;
  localparam int FIRST_CHANGE = 4;
  localparam int DECISION_LEAVE = 30;
  localparam int AT_ONCE_LEAVE = 3;
  localparam int TOKEN_SPACING = 64;
  localparam longint NEVER = longint'(1) << 60;

  bmcd_vv_pulses pulses;
  bmcd_vv_input inputs[$];

  // Symbol queue
  bit fresh;
  int loaded;
  longint last_end;
  longint served_ready[$];
  longint served_end[$];

  // Silence counts
  bit seen[32];
  bit entered[32];
  longint last_beat[32];
  longint due_cache[32];
  longint due_total[32];
  longint last_entry;
  longint beat_cycles[$];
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
    fresh = 1;
    loaded = -1;
    last_end = 0;
    served_ready.delete();
    served_end.delete();
    foreach (seen[s]) begin
      seen[s] = 0;
      entered[s] = 0;
      last_beat[s] = 0;
      due_total[s] = -1;
    end
    last_entry = -NEVER;
    beat_cycles.delete();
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
  function void add(bmcd_vv_input incoming);
    int at;
    at = inputs.size();
    while (at > 0 && inputs[at-1].cycle > incoming.cycle) at--;
    inputs.insert(at, incoming);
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

  // Take up an input beat after the model has worked on it. The beat restarts the silence count
  // of its slot, which drops a token that is due but has not entered.
  function void take(bmcd_vv_input incoming);
    longint due;
    int s;
    s = incoming.slot % 32;
    due = due_of(s);
    if (due >= 0 && due <= incoming.cycle) tokens_dropped++;
    seen[s] = 1;
    entered[s] = 0;
    if (incoming.cycle > last_beat[s]) last_beat[s] = incoming.cycle;
    due_total[s] = -1;
    beat_cycles.push_back(incoming.cycle);
    while (beat_cycles.size() > 1024) void'(beat_cycles.pop_front());
    if (incoming.token != null) serve(incoming.cycle + TOKEN_READY, incoming.token);
    if (incoming.at_once != null) begin
      at_once.push_back(incoming.at_once);
      at_once_ready.push_back(incoming.cycle + AT_ONCE_LEAVE);
    end
  endfunction

  function bit lane_beat(longint cycle);
    for (int i = beat_cycles.size() - 1; i >= 0; i--) begin
      if (beat_cycles[i] == cycle) return 1;
      if (beat_cycles[i] < cycle) break;
    end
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
    foreach (due[s]) begin
      due[s] = due_of(s);
      if (due[s] < 0) due[s] = NEVER;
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

  // A silence token enters with the work the model did for it
  function void enter(longint cycle, bmcd_vv_token token);
    entered[token.slot%32] = 1;
    last_entry = cycle;
    tokens_entered++;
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
endclass

// Lane schedules of the demodulator and the beats waiting for their leave cycles
class bmcd_vv_timing;
  bmcd_vv_pulses pulses;
  bmcd_vv_lane_clock lanes[2];
  bmcd_vv_beat held[2][$];
  // Cycle up to which the lanes have run
  longint reached;
  int delivered;
  int untimed;
  // Beats that a reset stopped before they left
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

  function void add_input(bmcd_vv_input incoming);
    if (incoming.cycle < reached) late_inputs++;
    lanes[incoming.slot/32].add(incoming);
  endfunction

  function void hold(bmcd_vv_beat beat);
    held[beat.slot/32].push_back(beat);
  endfunction

  // Earliest leave cycle of a beat not yet handed out, which is at least the limit for a beat
  // that its lane has not sent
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

  // Beats whose leave cycles are known, in the order the model made them in each lane. At a
  // reset the beats not sent before it are dropped.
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
