// Monitor model: contexts, misses and counters

class bmcd_mon_model;
  static int CONTEXTS = 8;
  static int TIME_OUT = 1024;

  // Earliest job after a closing sample on the lane, and after an abort marker or frame_relock.
  // Both go through the lane register once, and a sample is evaluated one cycle later. A miss
  // may leave in the cycle its marker would start a job.
  static int SAMPLE_LEAD = 3;
  static int MARKER_LEAD = 2;
  // CORDIC jobs of a measured synchronization or acquisition burst
  static int SYNC_JOBS = 6;
  static int ACQ_JOBS = 27;

  int frame_ticks;
  int signal_level;
  int uw_threshold;

  bmcd_mon_context contexts[8];
  bit closed[8];
  int context_key[8];
  longint last_beat[8];

  // Expected beats by burst key, with the context that will free on each
  bmcd_mon_meas expected[int];
  int expected_context[int];

  // Counters as the DUT keeps them
  longint measured;
  longint no_monitor;
  longint no_signal;
  longint outside;

  // Cycle schedule of the measurement stream, kept only when timed is set
  static int MISS_DEPTH = 64;
  static int MISS_SPACING = 4;
  static int RESULT_DELAY = 21;
  bit timed;
  longint now;
  longint load_at[8];
  longint close_at[8];
  bit sample_close[8];
  bit waiting[8];
  int jobs[8];
  longint result_at[8];
  longint jobs_until;
  longint miss_out;
  bmcd_mon_meas misses[$];
  bmcd_mon_meas due[longint];
  longint lost;
  // First cycle in which stat_lost counts each lost miss
  longint lost_cycles[$];

  function new(int frame_ticks, int signal_level = 64, int uw_threshold = 6);
    this.frame_ticks = frame_ticks;
    this.signal_level = signal_level;
    this.uw_threshold = uw_threshold;
    timed = 1'b0;
    reset();
  endfunction

  // Drop every open burst and queued miss
  function void reset();
    foreach (contexts[index]) begin
      contexts[index] = null;
      closed[index]   = 1'b0;
    end
    expected.delete();
    expected_context.delete();
    foreach (waiting[index]) begin
      waiting[index]   = 1'b0;
      result_at[index] = -1;
    end
    now = -1;
    jobs_until = -1;
    miss_out = -100;
    misses.delete();
    due.delete();
    lost = 0;
    lost_cycles.delete();
    measured = 0;
    no_monitor = 0;
    no_signal = 0;
    outside = 0;
  endfunction

  function int busy();
    int count;
    count = 0;
    foreach (contexts[index]) if (contexts[index] != null) count++;
    return count;
  endfunction

  // Opening marker, returns the context taken or -1. A marker whose lane cycle is known only
  // within a window gives its first and last cycle.
  function int marker(bit [BMCD_DESC_W-1:0] desc, longint cycle, longint earliest = -1,
                      longint latest = -1);
    bmcd_mon_meas meas;
    int kind;
    bit [BMCD_DESC_FLAGS_W-1:0] flags;
    kind  = int'(desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W]);
    flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
    if (kind != BMCD_TYPE_SYNC && kind != BMCD_TYPE_ACQ) return -1;

    // The marker is evaluated in the next cycle, after the results and misses of that cycle
    if (timed) advance(cycle + 1);

    // RELOCK alone aborts the named burst if a context still measures it, else it is ignored
    if (earliest < 0) earliest = cycle;
    if (latest < 0) latest = cycle;
    if (flags[BMCD_FLAG_RELOCK] && !flags[BMCD_FLAG_ERASE] && !flags[BMCD_FLAG_PLAN_ERROR]) begin
      abort(desc, cycle, earliest, latest);
      return -1;
    end

    // Flagged markers are missed at once
    meas = new();
    meas.kind = kind;
    meas.terminal = int'(desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W]);
    meas.frame = int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]);
    meas.slot = int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]);
    meas.time_slot = int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]);
    meas.cycle = cycle;
    if (flags[BMCD_FLAG_PLAN_ERROR]) meas.cause = BMCD_CAUSE_PLAN_ERROR;
    else if (flags[BMCD_FLAG_RELOCK]) meas.cause = BMCD_CAUSE_RELOCK;
    else if (flags[BMCD_FLAG_ERASE]) meas.cause = BMCD_CAUSE_PLAN_ERROR;
    meas.ready = earliest + MARKER_LEAD;
    meas.ready_late = latest + MARKER_LEAD;
    if (meas.cause != 0) begin
      add(meas, -1);
      return -1;
    end

    // Lowest free context
    foreach (contexts[index]) begin
      if (contexts[index] == null) begin
        contexts[index] = new(desc, frame_ticks);
        closed[index] = 1'b0;
        last_beat[index] = cycle;
        context_key[index] = meas.key();
        load_at[index] = cycle + 1;
        waiting[index] = 1'b0;
        result_at[index] = -1;
        return index;
      end
    end
    meas.cause = BMCD_CAUSE_NO_MONITOR;
    no_monitor++;
    add(meas, -1);
    return -1;
  endfunction

  // Close a context without a measurement, with one empty job from ready on
  function void close_relock(int index, longint cycle, longint ready, longint ready_late = -1);
    bmcd_mon_meas meas;
    meas = new();
    meas.kind = contexts[index].kind;
    meas.terminal = contexts[index].terminal;
    meas.frame = contexts[index].frame;
    meas.slot = contexts[index].slot;
    meas.time_slot = contexts[index].time_slot;
    meas.cause = BMCD_CAUSE_RELOCK;
    meas.cycle = cycle;
    meas.jobs = 1;
    meas.ready = ready;
    meas.ready_late = (ready_late < 0) ? ready : ready_late;
    closed[index] = 1'b1;
    add(meas, index);
    if (timed) hold(index, cycle + 1, 1, 1'b0);
  endfunction

  function void abort(bit [BMCD_DESC_W-1:0] desc, longint cycle, longint earliest, longint latest);
    foreach (contexts[index]) begin
      if (contexts[index] != null && !closed[index] &&
          contexts[index].slot == int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]) &&
          contexts[index].frame == int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]) &&
          contexts[index].time_slot == int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]))
        close_relock(index, cycle, cycle + MARKER_LEAD);
    end
  endfunction

  // A re-lock closes every open context
  function void relock(longint cycle);
    if (timed) begin
      relock_timed(cycle);
      return;
    end
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index]) close_relock(index, cycle, cycle + MARKER_LEAD);
  endfunction

  // Any beat of a slot, sample or marker, restarts the time-out of its open contexts
  function void slot_beat(int slot, longint cycle);
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index] && contexts[index].slot == slot)
      last_beat[index] = cycle;
  endfunction

  // Close contexts whose slot has been silent for the time-out, after the beats of this cycle.
  // The close belongs to the cycle the time-out names, however late this call comes.
  function void expire(longint cycle);
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index] && cycle - last_beat[index] >= TIME_OUT)
      close_relock(index, last_beat[index] + TIME_OUT, last_beat[index] + TIME_OUT + 1);
  endfunction

  // One sample beat, feeds every open context of its slot
  function void sample (int slot, bit [BMCD_TAG_W-1:0] tag, bit on_time, bit [31:0] data,
                        longint cycle);
    bmcd_mon_meas meas;
    int sample_i;
    int sample_q;
    sample_i = int'($signed(data[15:0]));
    sample_q = int'($signed(data[31:16]));
    foreach (contexts[index]) begin
      if (contexts[index] != null && !closed[index] && contexts[index].slot == slot) begin
        if (contexts[index].take(tag, on_time, sample_i, sample_q)) begin
          closed[index] = 1'b1;
          meas = contexts[index].result(signal_level, uw_threshold);
          meas.cycle = cycle;
          meas.ready = cycle + SAMPLE_LEAD;
          meas.ready_late = meas.ready;
          meas.jobs = (meas.kind == BMCD_TYPE_SYNC) ? SYNC_JOBS :
              (contexts[index].length < 64) ? 1 : ACQ_JOBS;
          add(meas, index);
          if (timed) hold(index, cycle + 2, job_count(contexts[index]), 1'b1);
        end
      end
    end
  endfunction

  function void add(bmcd_mon_meas meas, int index);
    if (timed && index < 0 && misses.size() >= MISS_DEPTH) begin
      lost++;
      lost_cycles.push_back(meas.cycle + 2);
      return;
    end
    if (timed && index < 0) misses.push_back(meas);
    if (expected.exists(meas.key()))
      $fatal(1, "mon model: two bursts in flight with key %0d (%s)", meas.key(), meas.show());
    meas.held = index >= 0;
    meas.context_index = index;
    expected[meas.key()] = meas;
    expected_context[meas.key()] = index;
    if (meas.cause == BMCD_CAUSE_NONE && !meas.outside) measured++;
    if (meas.cause == BMCD_CAUSE_NO_SIGNAL) no_signal++;
    if (meas.outside) outside++;
  endfunction

  // The DUT beat of a burst has left, so its context is free in this cycle
  function bmcd_mon_meas take_expected(int key);
    bmcd_mon_meas meas;
    int index;
    if (!expected.exists(key)) return null;
    meas  = expected[key];
    index = expected_context[key];
    expected.delete(key);
    expected_context.delete(key);
    if (index >= 0 && !timed) begin
      contexts[index] = null;
      closed[index]   = 1'b0;
    end
    return meas;
  endfunction

  // CORDIC jobs of a context closed by its last sample
  static function int job_count(bmcd_mon_context burst);
    if (burst.kind == BMCD_TYPE_ACQ && burst.length < 64) return 1;
    return (burst.kind == BMCD_TYPE_ACQ) ? bmcd_mon_context::CANDIDATES + 6 : 6;
  endfunction

  // A closed context waits for the scheduler from the cycle after its close
  function void hold(int index, longint close_cycle, int job_total, bit by_sample);
    close_at[index] = close_cycle;
    jobs[index] = job_total;
    sample_close[index] = by_sample;
    waiting[index] = 1'b1;
    result_at[index] = -1;
  endfunction

  // frame_relock in cycle R closes, in R + 1, every context loaded by then and not yet closed,
  // and takes over a close by a sample that left post in R - 1
  function void relock_timed(longint cycle);
    bmcd_mon_meas meas;
    foreach (contexts[index]) begin
      if (contexts[index] == null || load_at[index] > cycle) continue;
      if (closed[index] && !(waiting[index] && sample_close[index] && close_at[index] == cycle + 1))
        continue;
      if (closed[index]) begin
        meas = expected[context_key[index]];
        expected.delete(context_key[index]);
        expected_context.delete(context_key[index]);
        if (meas.cause == BMCD_CAUSE_NONE && !meas.outside) measured--;
        if (meas.cause == BMCD_CAUSE_NO_SIGNAL) no_signal--;
        if (meas.outside) outside--;
      end
      close_relock(index, cycle, cycle + MARKER_LEAD);
    end
  endfunction

  // Run the job scheduler and the measurement stream up to a cycle
  function void advance(longint limit);
    if (now < 0) now = limit - 1;
    while (now < limit) begin
      now++;
      step(now);
    end
  endfunction

  // One cycle: pick a closed context when no job or the last job of a context is issued, then
  // put a result beat, or else the head of the miss queue, on the stream
  function void step(longint cycle);
    bmcd_mon_meas meas;
    if (cycle >= jobs_until) begin
      foreach (contexts[index]) begin
        if (contexts[index] == null || !waiting[index] || close_at[index] > cycle - 1) continue;
        waiting[index] = 1'b0;
        jobs_until = cycle + jobs[index];
        result_at[index] = jobs_until + RESULT_DELAY;
        due[result_at[index]] = expected[context_key[index]];
        break;
      end
    end
    if (due.exists(cycle)) begin
      foreach (contexts[index])
      if (contexts[index] != null && result_at[index] == cycle) begin
        contexts[index] = null;
        closed[index] = 1'b0;
        result_at[index] = -1;
      end
      return;
    end
    if (misses.size() > 0 && misses[0].cycle + 3 <= cycle && miss_out + MISS_SPACING <= cycle) begin
      meas = misses.pop_front();
      due[cycle] = meas;
      miss_out = cycle;
    end
  endfunction

  // Value of stat_lost in a cycle
  function longint lost_by(longint cycle);
    longint count;
    count = 0;
    foreach (lost_cycles[index]) if (lost_cycles[index] <= cycle) count++;
    return count;
  endfunction

  // Beat that the stream carries in a cycle, or null
  function bmcd_mon_meas due_at(longint cycle);
    bmcd_mon_meas meas;
    if (!due.exists(cycle)) return null;
    meas = due[cycle];
    due.delete(cycle);
    return meas;
  endfunction

  // Keys of bursts still held by a context that has not closed
  function int open_contexts();
    int count;
    count = 0;
    foreach (contexts[index]) if (contexts[index] != null && !closed[index]) count++;
    return count;
  endfunction
endclass
