// Monitor model: contexts, misses and counters

class bmcd_mon_model;
  static int CONTEXTS = 8;

  int frame_ticks;
  int signal_level;
  int uw_threshold;

  bmcd_mon_context contexts[8];
  bit closed[8];
  int context_key[8];

  // Expected beats by burst key, with the context that will free on each
  bmcd_mon_meas expected[int];
  int expected_context[int];

  // Counters as the DUT keeps them
  longint measured;
  longint no_monitor;
  longint no_signal;
  longint outside;

  function new(int frame_ticks, int signal_level = 64, int uw_threshold = 6);
    this.frame_ticks  = frame_ticks;
    this.signal_level = signal_level;
    this.uw_threshold = uw_threshold;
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

  // Opening marker, returns the context taken or -1
  function int marker(bit [BMCD_DESC_W-1:0] desc, longint cycle);
    bmcd_mon_meas meas;
    int kind;
    bit [BMCD_DESC_FLAGS_W-1:0] flags;
    kind  = int'(desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W]);
    flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
    if (kind != BMCD_TYPE_SYNC && kind != BMCD_TYPE_ACQ) return -1;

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
        contexts[index] = new(desc, frame_ticks);
        closed[index] = 1'b0;
        context_key[index] = meas.key();
        return index;
      end
    end
    meas.cause = BMCD_CAUSE_NO_MONITOR;
    no_monitor++;
    add(meas, -1);
    return -1;
  endfunction

  // Close a context without a measurement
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
  endfunction

  function void abort(bit [BMCD_DESC_W-1:0] desc, longint cycle);
    foreach (contexts[index]) begin
      if (contexts[index] != null && !closed[index] &&
          contexts[index].slot == int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]) &&
          contexts[index].frame == int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]) &&
          contexts[index].time_slot == int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]))
        close_relock(index, cycle);
    end
  endfunction

  // A re-lock closes every open context
  function void relock(longint cycle);
    foreach (contexts[index])
    if (contexts[index] != null && !closed[index]) close_relock(index, cycle);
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
        end
      end
    end
  endfunction

  function void add(bmcd_mon_meas meas, int index);
    if (expected.exists(meas.key()))
      $fatal(1, "mon model: two bursts in flight with key %0d (%s)", meas.key(), meas.show());
    meas.held = index >= 0;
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
    if (index >= 0) begin
      contexts[index] = null;
      closed[index]   = 1'b0;
    end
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
