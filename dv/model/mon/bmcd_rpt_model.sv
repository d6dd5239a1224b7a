// Report model

// One report record as two beats, with what the model knows about it
class bmcd_report;
  bit [63:0] beats[2];
  int epoch;
  int kind;
  int terminal;
  int frame;
  int slot;
  int time_slot;
  int total;
  // Edges of the first and the tlast transfer on m_report_*
  longint arrival;
  longint first_edge;
  // Model only: offer cycle, and whether the record was dropped or cut by a reset
  longint offer;
  bit dropped;
  bit cut;

  function new();
    beats = '{64'd0, 64'd0};
    epoch = 0;
    kind = 0;
    terminal = 0;
    frame = 0;
    slot = 0;
    time_slot = 0;
    total = 0;
    arrival = -1;
    first_edge = -1;
    offer = -1;
    dropped = 0;
    cut = 0;
  endfunction

  // Fields of a received record
  function void decode();
    kind = int'(beats[0][1:0]);
    terminal = int'(beats[0][13:2]);
    frame = int'(beats[0][21:14]);
    if (kind == 2) begin
      slot = int'(beats[0][37:32]);
      time_slot = int'(beats[0][44:40]);
    end
  endfunction

  function string key();
    if (kind == 1) return $sformatf("report %0d:%0d/t%0d", epoch, frame, terminal);
    return $sformatf("acquisition %0d:%0d/%0d/%0d", epoch, frame, time_slot, slot);
  endfunction

  function int count();
    return int'(beats[0][39:32]);
  endfunction

  function int missed();
    return int'(beats[0][47:40]);
  endfunction

  function string show();
    shortint fraction;
    shortint frequency;
    byte offset;
    fraction = beats[0][63:48];
    frequency = beats[1][15:0];
    offset = byte'($signed(beats[1][20:16]));
    if (kind == 1)
      return $sformatf(
          "%s cause %0d count %0d missed %0d fraction %0d frequency %0d",
          key(),
          beats[0][24:22],
          beats[0][39:32],
          beats[0][47:40],
          fraction,
          frequency
      );
    return $sformatf(
        "%s terminal %0d cause %0d outside %0d offset %0d fraction %0d frequency %0d",
        key(),
        terminal,
        beats[0][24:22],
        beats[0][25],
        offset,
        fraction,
        frequency
    );
  endfunction
endclass

// Accumulator entry of one terminal in one period
class bmcd_rpt_entry;
  int terminal;
  int first;
  longint sum_difference;
  longint sum_frequency;
  int count;
  int missed;
  int cause;
  int beats;

  function new(int terminal);
    this.terminal = terminal;
    first = 0;
    sum_difference = 0;
    sum_frequency = 0;
    count = 0;
    missed = 0;
    cause = 0;
    beats = 0;
  endfunction

  function void add(bmcd_mon_meas meas);
    beats++;
    if (meas.cause != BMCD_CAUSE_NONE) begin
      if (missed < 255) missed++;
      cause = meas.cause;
    end else if (count == 0) begin
      first = meas.fraction;
      sum_difference = 0;
      sum_frequency = meas.frequency;
      count = 1;
    end else if (count < 255) begin
      sum_difference += bmcd_mon_math::wrap16(meas.fraction - first);
      sum_frequency += meas.frequency;
      count++;
    end
  endfunction
endclass

// One correction period of one reset epoch
class bmcd_rpt_period;
  int epoch;
  int bank;
  int first_frame;
  int first_number;
  int frames;
  int frames_run;
  // Frame start of the epoch that opened the period, counted from 0
  int open_start;
  // frame_start pulses that opened and closed the period, and the drain
  longint open_edge;
  longint close_edge;
  longint drain_start;
  longint drain_end;
  bmcd_rpt_entry entries[int];
  int order[$];

  function new(int epoch, int bank, int first_number, int frames, int open_start,
               longint open_edge);
    this.epoch = epoch;
    this.bank = bank;
    this.first_number = first_number;
    first_frame = first_number % 256;
    this.frames = frames;
    this.open_start = open_start;
    this.open_edge = open_edge;
    frames_run = 1;
    close_edge = -1;
    drain_start = -1;
    drain_end = -1;
  endfunction

  // Frame starts since the period's first and last frames started, saturating at 255
  function int since_first(int latest_start);
    return (latest_start - open_start > 255) ? 255 : latest_start - open_start;
  endfunction

  function int since_last(int latest_start);
    int count;
    count = latest_start - (open_start + frames_run - 1);
    return (count > 255) ? 255 : count;
  endfunction

  // Whether the frame of a frame start lies in the period
  function bit holds(int start);
    return start >= open_start && start < open_start + frames_run;
  endfunction
endclass

// A beat on s_meas_*, a frame_start pulse or a reset, in cycle order
class bmcd_rpt_event;
  longint cycle;
  int kind;
  int epoch;
  bmcd_mon_meas meas;
  int number;
  int setting;
  // Frame start that a late beat's frame is read as, -1 before the first
  int start;
endclass

// Report unit to the cycle: input queue, periods, drains, the record queue and its output
class bmcd_rpt_model;
  // A bank is ready from the 8,193rd cycle after the frame_start pulse at the earliest, and a
  // drain's first report is on the port 7 cycles after the drain starts when nothing holds it
  static int DRAIN_READY = 8193;
  static int REPORT_LATENCY = 7;
  static int INPUT_QUEUE = 32;
  static int RECORD_QUEUE = 16;
  static int NEXT_QUEUE = 8;
  static int READ_TO_OFFER = 5;
  static int EVENT_BEAT = 0;
  static int EVENT_FRAME = 1;
  static int EVENT_RESET = 2;

  bmcd_rpt_event events[$];
  int next_event;
  longint now;
  int epoch;

  // Input queue, with the last placed synchronization beat, acquisition and any take
  bmcd_rpt_event queue[$];
  // Beats of the next frame moved aside, each due from the cycle after the next frame_start
  bmcd_rpt_event next_queue[$];
  longint next_due[$];
  longint sync_placed;
  int sync_bank;
  longint acq_taken;
  longint input_taken;
  longint take_cycles[$];

  // Frame in progress and the count of frame starts before it, -1 before the first frame_start
  int frame_now;
  int latest_start;

  // Erasure runs of plan by first and last active cycle, in order
  longint erasing_first[$];
  longint erasing_last[$];

  // Periods, and the drain that runs
  bmcd_rpt_period periods[$];
  bmcd_rpt_period open;
  bmcd_rpt_period closed;
  bmcd_rpt_period waiting[$];
  bmcd_rpt_period draining;
  int drain_next;
  bmcd_report reads[$];

  // Record queue and its head
  bmcd_report held[$];
  bit head_sent;

  // Every record offered, and the counters with the cycles that count them
  bmcd_report records[$];
  longint late_cycles[$];
  bmcd_rpt_event late_beats[$];
  longint drop_cycles[$];
  longint lost_cycles[$];
  longint lost;
  int longest_queue;
  // Cycles in which the hold rule stopped a drain with terminals left
  int holds;

  // m_report_tready low runs, first and last edge
  longint low_from[$];
  longint low_to[$];

  function new();
    next_event = 0;
    now = 0;
    epoch = 0;
    frame_now = -1;
    latest_start = -1;
    sync_placed = -10;
    sync_bank = 0;
    acq_taken = -10;
    input_taken = -10;
    open = null;
    closed = null;
    draining = null;
    drain_next = 0;
    head_sent = 0;
    lost = 0;
    longest_queue = 0;
    holds = 0;
  endfunction

  static function int clamp_frames(int value);
    if (value == 0) return 1;
    if (value > 128) return 128;
    return value;
  endfunction

  // Inputs, each list in cycle order of its own
  function void add(bmcd_rpt_event item);
    int at;
    at = events.size();
    while (at > next_event && events[at-1].cycle > item.cycle) at--;
    events.insert(at, item);
  endfunction

  function void add_beat(bmcd_mon_meas meas, int for_epoch, longint cycle);
    bmcd_rpt_event item;
    item = new();
    item.kind = EVENT_BEAT;
    item.cycle = cycle;
    item.epoch = for_epoch;
    item.meas = meas;
    add(item);
  endfunction

  function void add_frame_start(longint cycle, int number, int for_epoch, int setting);
    bmcd_rpt_event item;
    item = new();
    item.kind = EVENT_FRAME;
    item.cycle = cycle;
    item.epoch = for_epoch;
    item.number = number;
    item.setting = setting;
    add(item);
  endfunction

  function void add_reset(longint cycle, int new_epoch);
    bmcd_rpt_event item;
    item = new();
    item.kind = EVENT_RESET;
    item.cycle = cycle;
    item.epoch = new_epoch;
    add(item);
  endfunction

  function void add_erasure_run(longint first, longint last);
    int at;
    at = erasing_first.size();
    while (at > 0 && erasing_first[at-1] > first) at--;
    erasing_first.insert(at, first);
    erasing_last.insert(at, last);
  endfunction

  // Whether plan_erasing is high in any cycle from first to last
  function bit erasing_between(longint first, longint last);
    foreach (erasing_first[i]) if (erasing_first[i] <= last && erasing_last[i] >= first) return 1;
    return 0;
  endfunction

  // A closed bank is ready once 8,193 cycles have passed since its closing frame_start and
  // 8,192 cycles of plan_erasing low lie right before the cycle
  function bit ready_in(bmcd_rpt_period period, longint c);
    return period.close_edge >= 0 && c >= period.close_edge + DRAIN_READY &&
        !erasing_between(c - DRAIN_READY + 1, c - 1);
  endfunction

  // First cycle from a given one in which a closed bank is ready, -1 while its period is open
  function longint drain_edge(bmcd_rpt_period period, longint from = 0);
    longint c;
    bit moved;
    if (period.close_edge < 0) return -1;
    c = (from > period.close_edge + DRAIN_READY) ? from : period.close_edge + DRAIN_READY;
    do begin
      moved = 0;
      foreach (erasing_first[i])
      if (erasing_first[i] <= c - 1 && erasing_last[i] >= c - DRAIN_READY + 1) begin
        c = erasing_last[i] + DRAIN_READY;
        moved = 1;
      end
    end while (moved);
    return c;
  endfunction

  // m_report_tready as sampled at an edge
  function bit ready(longint cycle);
    int low;
    int high;
    int middle;
    low  = 0;
    high = low_from.size() - 1;
    while (low <= high) begin
      middle = (low + high) / 2;
      if (low_to[middle] < cycle) low = middle + 1;
      else if (low_from[middle] > cycle) high = middle - 1;
      else return 0;
    end
    return 1;
  endfunction

  function int count_before(ref longint cycles[$], input longint limit);
    int total;
    total = 0;
    foreach (cycles[i]) if (cycles[i] < limit) total++;
    return total;
  endfunction

  function int late_before(longint limit);
    return count_before(late_cycles, limit);
  endfunction

  // Late beats of a terminal whose frame lies in a period
  function int late_of(bmcd_rpt_period period, int terminal);
    int total;
    total = 0;
    foreach (late_beats[i])
    if (late_beats[i].epoch == period.epoch && late_beats[i].meas.terminal == terminal &&
          period.holds(
            late_beats[i].start
        ))
      total++;
    return total;
  endfunction

  function int dropped_before(longint limit);
    return count_before(drop_cycles, limit);
  endfunction

  // Whether a bank holds an ended period whose drain has not ended. A drain that ends in cycle e
  // is cleared at the start of cycle e + 1, so this holds through e.
  function bit bank_held(int bank);
    if (draining != null && draining.bank == bank) return 1;
    foreach (waiting[i]) if (waiting[i].bank == bank) return 1;
    return 0;
  endfunction

  // Age of a beat's frame in frame starts, the latest started frame of that number
  function int age(int frame);
    return (frame_now - frame + 256) % 256;
  endfunction

  // Period of a synchronization beat's own frame at the start of a cycle, null when late. Ages
  // are compared with counts of frame starts that saturate at 255, so a period that runs on for
  // any number of frames takes every beat of ages 0 to 254.
  function bmcd_rpt_period find(int frame);
    int beat_age;
    if (frame_now < 0) return null;
    beat_age = age(frame);
    if (open != null && beat_age <= open.since_first(latest_start)) return open;
    if (closed == null || closed.drain_start >= 0) return null;
    if (beat_age >= closed.since_last(latest_start) && beat_age <= closed.since_first(latest_start))
      return closed;
    return null;
  endfunction

  // Late beat, with the frame start its frame is read as
  function void drop_late(bmcd_rpt_event item, longint c);
    item.start = (frame_now < 0) ? -1 : latest_start - age(item.meas.frame);
    late_beats.push_back(item);
    late_cycles.push_back(c + 1);
  endfunction

  // A beat of the frame after the one in progress, which is moved to the next-frame queue
  function bit coming(int frame);
    return frame_now >= 0 && age(frame) == 255;
  endfunction

  // Drain start and end cycles of a period, -1 where not reached yet
  function void drain_cycles(int index, output longint start, output longint finish);
    start  = periods[index].drain_start;
    finish = periods[index].drain_end;
  endfunction

  // Edge of the first timing report beat of a period on the port, -1 when none left
  function longint first_report_edge(int index);
    bmcd_rpt_period period;
    longint edge_index;
    period = periods[index];
    edge_index = -1;
    if (period.drain_start < 0) return -1;
    foreach (records[i])
    if (records[i].kind == 1 && records[i].epoch == period.epoch &&
          records[i].frame == period.first_frame && records[i].offer > period.drain_start &&
          (period.drain_end < 0 || records[i].offer <= period.drain_end + READ_TO_OFFER) &&
          records[i].first_edge >= 0 && (edge_index < 0 || records[i].first_edge < edge_index))
      edge_index = records[i].first_edge;
    return edge_index;
  endfunction

  // Everything that a reset clears
  function void clear(longint cycle, int new_epoch);
    foreach (held[i]) held[i].cut = 1;
    foreach (reads[i]) reads[i].cut = 1;
    held.delete();
    reads.delete();
    queue.delete();
    next_queue.delete();
    next_due.delete();
    head_sent = 0;
    frame_now = -1;
    latest_start = -1;
    open = null;
    closed = null;
    waiting.delete();
    draining = null;
    drain_next = 0;
    epoch = new_epoch;
  endfunction

  // A period that has run its frames runs on while the other bank still holds a period, so that
  // every period opens in a drained bank
  function void frame_start(bmcd_rpt_event item);
    bmcd_rpt_period period;
    frame_now = item.number % 256;
    latest_start++;
    foreach (next_due[i]) if (next_due[i] < 0) next_due[i] = item.cycle + 1;
    if (open != null && (open.frames_run < open.frames || bank_held(1 - open.bank))) begin
      open.frames_run++;
      return;
    end
    if (open != null) begin
      open.close_edge = item.cycle;
      waiting.push_back(open);
      closed = open;
    end
    period = new(
        item.epoch,
        (open == null) ? 0 : 1 - open.bank,
        item.number,
        clamp_frames(
            item.setting
        ),
        latest_start,
        item.cycle
    );
    periods.push_back(period);
    open = period;
  endfunction

  // Events of earlier cycles: beats on s_meas_* in cycle m are queued from m + 1, and a
  // frame_start in cycle f counts from f + 1
  function void take_events(longint cycle);
    bmcd_rpt_event item;
    int held;
    while (next_event < events.size() && events[next_event].cycle < cycle) begin
      item = events[next_event];
      next_event++;
      if (item.kind == EVENT_RESET) clear(item.cycle, item.epoch);
      else if (item.epoch != epoch) continue;
      else if (item.kind == EVENT_FRAME) frame_start(item);
      else begin
        // Judge room by the beats held at the start of the beat's cycle, a take in it included
        held = queue.size() + int'(input_taken == item.cycle);
        if (held >= INPUT_QUEUE) begin
          lost++;
          lost_cycles.push_back(item.cycle + 1);
        end else begin
          queue.push_back(item);
        end
      end
    end
  endfunction

  // Synchronization beat into its entry
  function void accumulate(bmcd_rpt_period period, bmcd_mon_meas meas);
    bmcd_rpt_entry entry;
    if (!period.entries.exists(meas.terminal)) begin
      entry = new(meas.terminal);
      period.entries[meas.terminal] = entry;
    end
    entry = period.entries[meas.terminal];
    if (entry.count == 0 && entry.missed == 0) begin
      period.order.push_back(meas.terminal);
    end
    entry.add(meas);
  endfunction

  // Head of the input queue taken in a cycle
  function void taken(longint c);
    input_taken = c;
    take_cycles.push_back(c);
  endfunction

  // First cycle from a given one in which something can happen
  function longint next_busy(longint from);
    longint next;
    if (queue.size() > 0 || next_queue.size() > 0 || held.size() > 0 || reads.size() > 0 ||
        draining != null)
      return from;
    next = (next_event < events.size()) ? events[next_event].cycle + 1 : longint'(1) << 62;
    foreach (waiting[i])
    if (drain_edge(waiting[i], from) < next) next = drain_edge(waiting[i], from);
    return (next > from) ? next : from;
  endfunction

  // One cycle of the record timing rules
  function void step(longint c);
    bmcd_report offered;
    bmcd_rpt_period period;
    bmcd_rpt_period chosen;
    bit hold;
    bit acq_now;
    int in_flight;
    int occupancy;

    take_events(c);
    occupancy = held.size();

    // A drain runs up to and including its end cycle
    if (draining != null && draining.drain_end >= 0 && draining.drain_end < c) draining = null;

    // Reports read and not yet offered, and the one offered now
    offered   = null;
    in_flight = 0;
    foreach (reads[i]) if (reads[i].offer >= c) in_flight++;
    if (reads.size() > 0 && reads[0].offer == c) offered = reads.pop_front();
    hold = ready(c - 1) && occupancy + in_flight >= RECORD_QUEUE;
    if (hold && draining != null && drain_next < draining.order.size()) holds++;

    // Due beats of the next-frame queue go ahead of the input queue, oldest first. Only a placed
    // beat blocks the two cycles after it, because a late beat touches no entry.
    acq_now = 0;
    if (next_queue.size() > 0 && next_due[0] >= 0 && next_due[0] <= c) begin
      if (c - sync_placed > 2) begin
        period = find(next_queue[0].meas.frame);
        if (period == null) begin
          drop_late(next_queue[0], c);
        end else begin
          accumulate(period, next_queue[0].meas);
          sync_placed = c;
          sync_bank   = period.bank;
        end
        void'(next_queue.pop_front());
        void'(next_due.pop_front());
      end

      // Head of the input queue
    end else if (queue.size() > 0 && c - sync_placed > 2) begin
      if (queue[0].meas.kind == BMCD_TYPE_ACQ) begin
        if (offered == null && acq_taken != c - 1 && !hold) begin
          offered   = bmcd_rpt_model::acquisition_record(queue.pop_front().meas, epoch);
          acq_taken = c;
          acq_now   = 1;
          taken(c);
        end
      end else if (coming(queue[0].meas.frame)) begin
        // Move a beat of the next frame aside without an entry access. It takes only its own
        // cycle, so the next head can be taken in the cycle after.
        if (next_queue.size() < NEXT_QUEUE) begin
          next_queue.push_back(queue.pop_front());
          next_due.push_back(-1);
          taken(c);
        end
      end else begin
        period = find(queue[0].meas.frame);
        if (period == null) begin
          drop_late(queue.pop_front(), c);
          taken(c);
        end else begin
          accumulate(period, queue.pop_front().meas);
          sync_placed = c;
          sync_bank   = period.bank;
          taken(c);
        end
      end
    end

    // Next terminal of the drain
    if (draining != null && c > draining.drain_start && (c - draining.drain_start) % 2 == 1 &&
        drain_next < draining.order.size() && !acq_now && acq_taken != c - 1 && !hold) begin
      reads.push_back(
          timing_record(
          draining.entries[draining.order[drain_next]], draining.first_frame, draining.epoch));
      reads[$].offer = c + READ_TO_OFFER;
      drain_next++;
      if (drain_next == draining.order.size()) draining.drain_end = c + 3;
    end

    // Drain start, bank 0 first
    if (draining == null) begin
      chosen = null;
      foreach (waiting[i]) begin
        period = waiting[i];
        if (!ready_in(period, c)) continue;
        if ((c - sync_placed <= 2) && sync_bank == period.bank) continue;
        if (chosen == null || period.bank == 0) chosen = period;
      end
      if (chosen != null) begin
        for (int i = 0; i < waiting.size(); i++)
        if (waiting[i] == chosen) begin
          waiting.delete(i);
          break;
        end
        draining = chosen;
        draining.drain_start = c;
        drain_next = 0;
        if (draining.order.size() == 0) draining.drain_end = c + 1;
      end
    end

    // Offer against the records held at the start of the cycle
    if (offered != null) begin
      offered.offer = c;
      records.push_back(offered);
      if (occupancy < RECORD_QUEUE) held.push_back(offered);
      else begin
        offered.dropped = 1;
        drop_cycles.push_back(c + 1);
      end
    end

    // Output beats, the first from the cycle after the record was queued
    if (held.size() > 0 && held[0].offer < c && ready(c)) begin
      if (!head_sent) begin
        held[0].first_edge = c;
        head_sent = 1;
      end else begin
        held[0].arrival = c;
        void'(held.pop_front());
        head_sent = 0;
      end
    end
    if (held.size() > longest_queue) longest_queue = held.size();
  endfunction

  // Run every cycle up to and including an edge
  function void run(longint upto);
    while (now <= upto) begin
      now = next_busy(now);
      if (now > upto) begin
        now = upto + 1;
        break;
      end
      step(now);
      now++;
    end
  endfunction

  static function bmcd_report acquisition_record(bmcd_mon_meas meas, int epoch);
    bmcd_report record;
    record = new();
    record.epoch = epoch;
    record.kind = 2;
    record.terminal = meas.terminal;
    record.frame = meas.frame;
    record.slot = meas.slot;
    record.time_slot = meas.time_slot;
    record.total = 1;
    record.beats[0][1:0] = 2'd2;
    record.beats[0][13:2] = 12'(meas.terminal);
    record.beats[0][21:14] = 8'(meas.frame);
    record.beats[0][24:22] = 3'(meas.cause);
    record.beats[0][25] = meas.outside;
    record.beats[0][37:32] = 6'(meas.slot);
    record.beats[0][44:40] = 5'(meas.time_slot);
    record.beats[0][63:48] = 16'(meas.fraction);
    record.beats[1][15:0] = 16'(meas.frequency);
    record.beats[1][20:16] = 5'(meas.offset);
    return record;
  endfunction

  // Average of a drained entry
  static function bmcd_report timing_record(bmcd_rpt_entry entry, int first_frame, int epoch);
    bmcd_report record;
    longint reciprocal;
    int fraction;
    int frequency;
    record = new();
    record.epoch = epoch;
    record.kind = 1;
    record.terminal = entry.terminal;
    record.frame = first_frame;
    record.total = entry.count + entry.missed;
    fraction = 0;
    frequency = 0;
    if (entry.count > 0) begin
      reciprocal = bmcd_mon_math::reciprocal(entry.count);
      fraction =
          bmcd_mon_math::wrap16(entry.first + ((entry.sum_difference * reciprocal + 32768) >>> 16));
      frequency = bmcd_mon_math::sat16((entry.sum_frequency * reciprocal + 32768) >>> 16);
    end
    record.beats[0][1:0]   = 2'd1;
    record.beats[0][13:2]  = 12'(entry.terminal);
    record.beats[0][21:14] = 8'(first_frame);
    record.beats[0][24:22] = 3'(entry.missed > 0 ? entry.cause : 0);
    record.beats[0][39:32] = 8'(entry.count);
    record.beats[0][47:40] = 8'(entry.missed);
    record.beats[0][63:48] = 16'(fraction);
    record.beats[1][15:0]  = 16'(frequency);
    return record;
  endfunction
endclass
