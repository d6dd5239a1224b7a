// Monitor model: contexts, misses and counters

class bmcd_mon_model;
  static int CONTEXTS = 8;
  static int TIME_OUT = 1024;
  static int MISS_DEPTH = 64;
  static int MISS_SPACING = 4;
  static int RESULT_DELAY = 21;
  // CORDIC jobs of a measured synchronization or acquisition burst
  static int SYNC_JOBS = 6;
  static int ACQ_JOBS = 27;

  // Frame length in ticks by frame number, and the length used for a frame not yet entered
  int frame_ticks;
  int frame_length[256];
  bit frame_length_known[256];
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

  // Job scheduler and measurement stream, run cycle by cycle up to now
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
  // First cycle in which stat_no_monitor counts each marker that found no context
  longint no_monitor_cycles[$];

  function new(int frame_ticks, int signal_level = 64, int uw_threshold = 6);
    this.frame_ticks  = frame_ticks;
    this.signal_level = signal_level;
    this.uw_threshold = uw_threshold;
    foreach (frame_length_known[f]) frame_length_known[f] = 0;
    reset();
  endfunction

  // Length of a frame as it was configured, for the positions of samples that belong to it
  function void set_frame_length(int frame, int ticks);
    frame_length[frame%256] = ticks;
    frame_length_known[frame%256] = 1;
    frame_ticks = ticks;
  endfunction

  function int length_of(int frame);
    frame = ((frame % 256) + 256) % 256;
    return frame_length_known[frame] ? frame_length[frame] : frame_ticks;
  endfunction

  // Drop every open burst and queued miss
  function void reset();
    foreach (contexts[index]) begin
      contexts[index] = null;
      closed[index] = 1'b0;
      waiting[index] = 1'b0;
      result_at[index] = -1;
    end
    expected.delete();
    expected_context.delete();
    now = -1;
    jobs_until = -1;
    miss_out = -100;
    misses.delete();
    due.delete();
    lost = 0;
    lost_cycles.delete();
    no_monitor_cycles.delete();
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

  // Opening marker in its lane cycle, returns the context taken or -1
  function int marker(bit [BMCD_DESC_W-1:0] desc, longint cycle);
    bmcd_mon_meas meas;
    int kind;
    bit [BMCD_DESC_FLAGS_W-1:0] flags;
    kind  = int'(desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W]);
    flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
    if (kind != BMCD_TYPE_SYNC && kind != BMCD_TYPE_ACQ) return -1;

    // The marker is evaluated in the next cycle, after the results and misses of that cycle
    advance(cycle + 1);

    // RELOCK alone aborts the named burst if a context still measures it, else it is ignored
    if (flags[BMCD_FLAG_RELOCK] && !flags[BMCD_FLAG_ERASE] && !flags[BMCD_FLAG_PLAN_ERROR]) begin
      abort(desc, cycle);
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
    if (meas.cause != 0) begin
      add(meas, -1);
      return -1;
    end

    // Lowest free context
    foreach (contexts[index]) begin
      if (contexts[index] == null) begin
        contexts[index] = new(desc, length_of(meas.frame), length_of(meas.frame - 1));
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
    no_monitor_cycles.push_back(cycle + 2);
    add(meas, -1);
    return -1;
  endfunction

  // Close a context without a measurement in the cycle after a given one, with one empty job
  function void close_relock(int index, longint cycle);
    bmcd_mon_meas meas;
    meas = new();
    meas.kind = contexts[index].kind;
    meas.terminal = contexts[index].terminal;
    meas.frame = contexts[index].frame;
    meas.slot = contexts[index].slot;
    meas.time_slot = contexts[index].time_slot;
    meas.cause = BMCD_CAUSE_RELOCK;
    meas.cycle = cycle;
    closed[index] = 1'b1;
    add(meas, index);
    hold(index, cycle + 1, 1, 1'b0);
  endfunction

  // Withdraw the result of a close by a sample that a re-lock or an abort marker takes over
  function void withdraw(int index);
    bmcd_mon_meas meas;
    meas = expected[context_key[index]];
    expected.delete(context_key[index]);
    expected_context.delete(context_key[index]);
    if (meas.cause == BMCD_CAUSE_NONE && !meas.outside) measured--;
    if (meas.cause == BMCD_CAUSE_NO_SIGNAL) no_signal--;
    if (meas.outside) outside--;
  endfunction

  // A sample close in one of the given cycles that the scheduler has not reached yet
  function bit sample_close_in(int index, longint first, longint last);
    return closed[index] && waiting[index] && sample_close[index] && close_at[index] >= first &&
        close_at[index] <= last;
  endfunction

  // An abort marker in cycle m closes its burst in m + 1, also when the closing sample left a
  // cycle before it
  function void abort(bit [BMCD_DESC_W-1:0] desc, longint cycle);
    foreach (contexts[index]) begin
      if (contexts[index] == null ||
          contexts[index].slot != int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]) ||
          contexts[index].frame != int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]) ||
          contexts[index].time_slot != int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]))
        continue;
      if (closed[index] && !sample_close_in(index, cycle + 1, cycle + 1)) continue;
      if (closed[index]) withdraw(index);
      close_relock(index, cycle);
    end
  endfunction

  // frame_relock in cycle R closes, in R + 1, every context loaded by then and not yet closed,
  // and takes over a close by a sample that left post in R - 1 or R
  function void relock(longint cycle);
    advance(cycle + 1);
    foreach (contexts[index]) begin
      if (contexts[index] == null || load_at[index] > cycle) continue;
      if (closed[index] && !sample_close_in(index, cycle + 1, cycle + 2)) continue;
      if (closed[index]) withdraw(index);
      close_relock(index, cycle);
    end
  endfunction

  // Any beat of a slot, sample or marker, restarts the time-out of its open contexts
  function void slot_beat(int slot, longint cycle);
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index] && contexts[index].slot == slot)
      last_beat[index] = cycle;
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
          add(meas, index);
          hold(index, cycle + 2, job_count(contexts[index]), 1'b1);
        end
      end
    end
  endfunction

  function void add(bmcd_mon_meas meas, int index);
    if (index < 0 && misses.size() >= MISS_DEPTH) begin
      lost++;
      lost_cycles.push_back(meas.cycle + 2);
      return;
    end
    if (index < 0) misses.push_back(meas);
    if (expected.exists(meas.key()))
      $fatal(1, "mon model: two bursts in flight with key %0d (%s)", meas.key(), meas.show());
    meas.held = index >= 0;
    expected[meas.key()] = meas;
    expected_context[meas.key()] = index;
    if (meas.cause == BMCD_CAUSE_NONE && !meas.outside) measured++;
    if (meas.cause == BMCD_CAUSE_NO_SIGNAL) no_signal++;
    if (meas.outside) outside++;
  endfunction

  // The DUT beat of a burst has left. Its context was freed in the cycle of the beat.
  function bmcd_mon_meas take_expected(int key);
    bmcd_mon_meas meas;
    if (!expected.exists(key)) return null;
    meas = expected[key];
    expected.delete(key);
    expected_context.delete(key);
    return meas;
  endfunction

  // CORDIC jobs of a context closed by its last sample
  static function int job_count(bmcd_mon_context burst);
    if (burst.kind == BMCD_TYPE_ACQ && burst.length < 64) return 1;
    return (burst.kind == BMCD_TYPE_ACQ) ? ACQ_JOBS : SYNC_JOBS;
  endfunction

  // A closed context waits for the scheduler from the cycle after its close
  function void hold(int index, longint close_cycle, int job_total, bit by_sample);
    close_at[index] = close_cycle;
    jobs[index] = job_total;
    sample_close[index] = by_sample;
    waiting[index] = 1'b1;
    result_at[index] = -1;
  endfunction

  // Run the job scheduler and the measurement stream up to a cycle
  function void advance(longint limit);
    if (now < 0) now = limit - 1;
    while (now < limit) begin
      now++;
      step(now);
    end
  endfunction

  // One cycle: close contexts that timed out, pick a closed context when no job or the last job
  // of a context is issued, then put a result beat, or else the head of the miss queue, on the
  // stream
  function void step(longint cycle);
    bmcd_mon_meas meas;
    bit result_beat;

    // Time out a context whose slot was last evaluated 1,024 cycles before its close
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index] && last_beat[index] + TIME_OUT + 1 <= cycle - 1)
      close_relock(index, last_beat[index] + TIME_OUT);

    // Pick the lowest closed context
    if (cycle >= jobs_until) begin
      foreach (contexts[index]) begin
        if (contexts[index] == null || !waiting[index] || close_at[index] > cycle - 1) continue;
        waiting[index] = 1'b0;
        jobs_until = cycle + jobs[index];
        result_at[index] = jobs_until + RESULT_DELAY;
        meas = expected.exists(context_key[index]) ? expected[context_key[index]] : null;
        if (meas != null) meas.beat_cycle = result_at[index];
        due[result_at[index]] = meas;
        break;
      end
    end

    // Free the context of a result beat, or send a miss
    result_beat = 1'b0;
    foreach (contexts[index])
    if (contexts[index] != null && result_at[index] == cycle) begin
      contexts[index] = null;
      closed[index] = 1'b0;
      result_at[index] = -1;
      result_beat = 1'b1;
    end
    if (result_beat) return;
    if (misses.size() > 0 && misses[0].cycle + 3 <= cycle && miss_out + MISS_SPACING <= cycle) begin
      meas = misses.pop_front();
      meas.beat_cycle = cycle;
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

  // Drop the bursts of contexts that have not closed, which give no beat
  function void drop_open();
    foreach (contexts[index]) if (contexts[index] != null && !closed[index]) contexts[index] = null;
  endfunction

  // Run until every closed context and queued miss has its beat and every open context has timed
  // out
  function void settle();
    while (misses.size() > 0 || busy() > 0) advance(now + 1);
  endfunction

  // Beat that the stream carries in a cycle, or null
  function bmcd_mon_meas due_at(longint cycle);
    bmcd_mon_meas meas;
    if (!due.exists(cycle)) return null;
    meas = due[cycle];
    due.delete(cycle);
    return meas;
  endfunction

  // Contexts that hold a burst and have not closed
  function int open_contexts();
    int count;
    count = 0;
    foreach (contexts[index]) if (contexts[index] != null && !closed[index]) count++;
    return count;
  endfunction
endclass
