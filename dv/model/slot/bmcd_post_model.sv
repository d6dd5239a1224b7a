// Slot processing reference model

// One beat of a post lane
class bmcd_post_beat;
  // Cycle after the hand-over in which the lane sends the beat, -1 when not scheduled, and the
  // beat's place in its block, one per tick position and one for a marker
  int lane_cycle = -1;
  int position = 0;
  // Cycle in which an erasure marker entered its lane's queue, -1 when not known
  longint queued = -1;
  // Cycle in which the beat leaves on its lane output, -1 when not known
  longint leave = -1;
  // Beat that the lanes do not send, because the block is skipped or the slot is closed there.
  // The model still runs the filters of every slot that is not forced off.
  bit skipped = 0;
  bit marker;
  int slot;
  bit [BMCD_TAG_W-1:0] tag;
  int rate;
  bit on_time;
  int data_i;
  int data_q;
  bit saturated;
  bit coef_error;
  bit [BMCD_DESC_W-1:0] desc;

  function string describe();
    if (marker)
      return $sformatf(
          "marker slot %0d tag %0d:%0d rate %0d desc %h",
          slot,
          tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W],
          tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W],
          rate,
          desc
      );
    return $sformatf(
        "sample slot %0d tag %0d:%0d rate %0d on_time %0d data (%0d, %0d) marks %0d%0d",
        slot,
        tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W],
        tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W],
        rate,
        on_time,
        data_i,
        data_q,
        saturated,
        coef_error
    );
  endfunction

  function bit same(bmcd_post_beat other);
    return marker == other.marker && slot == other.slot && tag == other.tag &&
        rate == other.rate && on_time == other.on_time && data_i == other.data_i &&
        data_q == other.data_q && saturated == other.saturated &&
        coef_error == other.coef_error && desc == other.desc;
  endfunction
endclass

// Eight ticks of FFT output as the corner turn holds them
class bmcd_post_unit;
  int x_re[BMCD_UNIT_TICKS][BMCD_SLOTS];
  int x_im[BMCD_UNIT_TICKS][BMCD_SLOTS];
  bit written[BMCD_UNIT_TICKS];
  bit [BMCD_TAG_W-1:0] tag[BMCD_UNIT_TICKS];
  bit saturated[BMCD_UNIT_TICKS];
  bit coef_error[BMCD_UNIT_TICKS];
  bit [BMCD_SLOTS-1:0] slot_enable;
  // Slots that the lanes schedule, and so spend cycles on, when it differs from slot_enable
  bit [BMCD_SLOTS-1:0] lane_enable;
  // Cycle in which the unit reached the lanes, -1 when not known
  longint arrival;

  function new();
    foreach (written[k]) written[k] = 0;
    slot_enable = '0;
    lane_enable = '1;
    arrival = -1;
  endfunction
endclass

// Fields of a burst descriptor
class bmcd_desc_fields;
  static function int kind(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W]);
  endfunction
  static function int rate(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W]);
  endfunction
  static function int modulation(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W]);
  endfunction
  static function int length(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W]);
  endfunction
  static function int terminal(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W]);
  endfunction
  static function int slot(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]);
  endfunction
  static function int time_slot(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]);
  endfunction
  static function int frame(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]);
  endfunction
  static function int start(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]);
  endfunction
  static function int flags(bit [BMCD_DESC_W-1:0] desc);
    return int'(desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W]);
  endfunction

  static function bit [BMCD_DESC_W-1:0] pack(int kind, int rate, int modulation, int length,
                                             int terminal, int slot, int time_slot, int frame,
                                             int start, int flags);
    bit [BMCD_DESC_W-1:0] desc;
    desc = '0;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = kind;
    desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = rate;
    desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = modulation;
    desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = length;
    desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = terminal;
    desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = slot;
    desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = time_slot;
    desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = frame;
    desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = start;
    desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W] = flags;
    return desc;
  endfunction
endclass

// Filter with its own history, newest sample at index 0
class bmcd_fir;
  int taps[];
  int fraction;
  int history_re[];
  int history_im[];

  function new(int taps[], int fraction);
    this.taps = taps;
    this.fraction = fraction;
    history_re = new[taps.size()];
    history_im = new[taps.size()];
    foreach (history_re[i]) begin
      history_re[i] = 0;
      history_im[i] = 0;
    end
  endfunction

  function void step(int in_re, int in_im, output int out_re, output int out_im);
    longint acc_re;
    longint acc_im;
    for (int i = history_re.size() - 1; i > 0; i--) begin
      history_re[i] = history_re[i-1];
      history_im[i] = history_im[i-1];
    end
    history_re[0] = in_re;
    history_im[0] = in_im;
    acc_re = 0;
    acc_im = 0;
    foreach (taps[i]) begin
      acc_re += longint'(taps[i]) * history_re[i];
      acc_im += longint'(taps[i]) * history_im[i];
    end
    out_re = int'(bmcd_sat(bmcd_rnd(acc_re, fraction), 16));
    out_im = int'(bmcd_sat(bmcd_rnd(acc_im, fraction), 16));
  endfunction
endclass

// Context of one slot
class bmcd_post_slot;
  bit [BMCD_DESC_W-1:0] next_desc;
  bit next_pending;
  int next_frequency;
  bit [BMCD_DESC_W-1:0] current_desc;
  bit current_valid;
  bit marker_pending;
  bit open;
  // Open as the lanes see it, from a marker in a block they process until a unit that skips it
  bit sent_open;
  // Flush blocks still owed after a re-lock
  int flushes;
  bit written;
  // Frequency word waiting for its word time
  bit word_pending;
  int word_next;
  bit [BMCD_TAG_W-1:0] word_time;
  int rate;
  int phase;
  int frequency;
  bmcd_fir hb1;
  bmcd_fir hb2;
  bmcd_fir rrc;

  function new(int hb1_taps[], int hb2_taps[], int rrc_taps[]);
    next_desc = '0;
    next_pending = 0;
    next_frequency = 0;
    current_desc = '0;
    current_valid = 0;
    marker_pending = 0;
    open = 0;
    sent_open = 0;
    flushes = 0;
    written = 0;
    word_pending = 0;
    word_next = 0;
    word_time = '0;
    rate = 0;
    phase = 0;
    frequency = 0;
    hb1 = new(hb1_taps, BMCD_HB1_FRAC);
    hb2 = new(hb2_taps, BMCD_HB2_FRAC);
    rrc = new(rrc_taps, BMCD_RRC_FRAC);
  endfunction
endclass

class bmcd_post_model;
  // Lane schedule from the hand-over: first context read, first block taken, flush block, and a
  // bound past every block
  localparam int LANE_FIRST_READ = 1;
  localparam int LANE_FIRST_TAKE = 5;
  localparam int FLUSH_CYCLES = 5;
  localparam int LANE_SPAN = 1000;
  // Cycles from the issue of a beat in a lane to its cycle on the lane output
  localparam int LANE_LATENCY = 33;
  // Frame length in ticks by frame number, and the length used for a frame not yet entered
  int frame_ticks;
  int frame_length[256];
  bit frame_length_known[256];
  int marker_lead_data;
  int header_symbols;
  int term_frequency[1 << BMCD_TERMINAL_W];
  bit term_error[1 << BMCD_TERMINAL_W];
  int slot_phase[BMCD_SLOTS];
  bmcd_post_slot slots[BMCD_SLOTS];
  int sine[513];
  int hb1[];
  int hb2[];
  int rrc[];
  bmcd_post_beat erasures[2][$];
  // Unit in progress in each lane, the lane lists, and each lane's next slot, context read,
  // block take and the end of its last block, in cycles from the lane's hand-over
  bmcd_post_unit current_unit[2];
  bit [BMCD_TAG_W-1:0] current_tag[2];
  bit listed[BMCD_SLOTS];
  int lane_slot[2];
  int lane_read[2];
  int lane_take[2];
  int lane_finish[2];
  int markers;
  int samples;
  // Whether the lanes process the block now run
  bit block_listed;
  // Markers that fell in a skipped block, and pending descriptors erased because a new one
  // replaced them or their start came unswitched, all counted across resets
  int markers_skipped;
  int replaced;
  int expired;
  // Bursts that owed their marker and were erased by an erase block, counted across resets
  int erased_owed;
  // Cycle in which the descriptors now written reach the erasure queue, when the model is not
  // run cycle by cycle
  longint queue_cycle;
  // Cycle-by-cycle run. Stores, unit arrivals and re-locks wait for their cycle, each lane reads
  // its slots in the cycles of the lane schedule, and an erasure leaves in the first free output
  // cycle from two cycles after its queue entry and after the one before.
  bit exact_erasures;
  longint now_cycle;
  longint store_cycle[$];
  bit [BMCD_DESC_W-1:0] store_desc[$];
  bmcd_post_unit arriving[$];
  longint relock_cycle[$];
  bmcd_post_unit lane_waiting[2];
  int lane_waits;
  int lane_skips;
  longint lane_handed[2];
  longint lane_end[2];
  bit lane_sent[2][longint];
  longint erasure_last[2];
  longint held_queued[2][$];
  longint held_leave[2][$];
  // Pending bits and flush debts change in their own cycles. A block clears the pending bit three
  // cycles after its read, and a store in between drops that clear.
  longint clear_at[BMCD_SLOTS];
  bit clear_by_block[BMCD_SLOTS];
  longint debt_set_at[BMCD_SLOTS];
  longint debt_end_at[BMCD_SLOTS];
  bit owes_flush[BMCD_SLOTS];
  longint read_at[BMCD_SLOTS];
  longint stored_at[BMCD_SLOTS];
  longint last_arrival;
  // Expiry checks. The slots noted at the last arrival with its unit tag, the checks whose
  // outcome is still open, and each lane's last check and last store that blocks one.
  bit noted[BMCD_SLOTS];
  bit [BMCD_TAG_W-1:0] noted_tag;
  int check_slot[$];
  longint check_cycle[$];
  bit check_due[$];
  longint lane_checked[2];
  longint lane_blocked[2];

  function new(int frame_ticks, int marker_lead_data = 8, int header_symbols = 0);
    this.frame_ticks = frame_ticks;
    this.marker_lead_data = marker_lead_data;
    this.header_symbols = header_symbols;
    exact_erasures = 0;
    markers_skipped = 0;
    replaced = 0;
    expired = 0;
    erased_owed = 0;
    lane_waits = 0;
    lane_skips = 0;
    foreach (term_frequency[t]) begin
      term_frequency[t] = 0;
      term_error[t] = 0;
    end
    foreach (slot_phase[s]) slot_phase[s] = 0;
    for (int i = 0; i <= 512; i++)
      sine[i] = int'($floor(32767.0 * $sin(2.0 * 3.14159265358979323846 * i / 2048.0) + 0.5));
    hb1 = new[BMCD_HB1_TAPS];
    hb2 = new[BMCD_HB2_TAPS];
    rrc = new[BMCD_RRC_TAPS];
    for (int i = 0; i < BMCD_HB1_TAPS; i++) hb1[i] = bmcd_hb1_coef(i);
    for (int i = 0; i < BMCD_HB2_TAPS; i++) hb2[i] = bmcd_hb2_coef(i);
    for (int i = 0; i < BMCD_RRC_TAPS; i++) rrc[i] = bmcd_rrc_coef(i);
    reset();
  endfunction

  function void reset();
    foreach (frame_length_known[f]) frame_length_known[f] = 0;
    foreach (slots[s]) slots[s] = new(hb1, hb2, rrc);
    foreach (erasures[l]) erasures[l].delete();
    current_unit = '{null, null};
    current_tag = '{'0, '0};
    lane_slot = '{32, 64};
    lane_read = '{0, 0};
    lane_take = '{0, 0};
    lane_finish = '{-1, -1};
    foreach (listed[s]) listed[s] = 0;
    markers = 0;
    samples = 0;
    block_listed = 1;
    queue_cycle = -1;
    now_cycle = -1;
    store_cycle.delete();
    store_desc.delete();
    arriving.delete();
    relock_cycle.delete();
    lane_waiting = '{null, null};
    lane_handed = '{-1, -1};
    lane_end = '{-1, -1};
    foreach (lane_sent[l]) lane_sent[l].delete();
    erasure_last = '{-1, -1};
    foreach (held_queued[l]) begin
      held_queued[l].delete();
      held_leave[l].delete();
    end
    foreach (clear_at[s]) begin
      clear_at[s] = -1;
      clear_by_block[s] = 0;
      debt_set_at[s] = -1;
      debt_end_at[s] = -1;
      owes_flush[s] = 0;
      read_at[s] = -10;
      stored_at[s] = -10;
      noted[s] = 0;
    end
    last_arrival = -10;
    noted_tag = '0;
    check_slot.delete();
    check_cycle.delete();
    check_due.delete();
    lane_checked = '{-10, -10};
    lane_blocked = '{-10, -10};
  endfunction

  // Chain delay in ticks, reserved rate 3 as rate 2
  static function int chain_delay(int rate);
    case (rate)
      0: return BMCD_CHAIN_DELAY_4096;
      1: return BMCD_CHAIN_DELAY_2048;
      default: return BMCD_CHAIN_DELAY_1024;
    endcase
  endfunction

  static function int effective_rate(int rate);
    return (rate > 2) ? 2 : rate;
  endfunction

  // Length of a frame as it was configured, for tags that belong to it
  function void set_frame_length(int frame, int ticks);
    frame_length[frame%256] = ticks;
    frame_length_known[frame%256] = 1;
    frame_ticks = ticks;
  endfunction

  function int length_of(int frame);
    frame = ((frame % 256) + 256) % 256;
    return frame_length_known[frame] ? frame_length[frame] : frame_ticks;
  endfunction

  // Tag moved by a number of ticks. A borrow takes the length of the frame it enters and a carry
  // the length of the frame it leaves.
  function bit [BMCD_TAG_W-1:0] tag_shift(int frame, int tick, int delta);
    longint value;
    bit [BMCD_TAG_W-1:0] tag;
    value = longint'(tick) + delta;
    frame = frame % 256;
    while (value < 0) begin
      frame = (frame + 255) % 256;
      value += length_of(frame);
    end
    while (value >= length_of(frame)) begin
      value -= length_of(frame);
      frame = (frame + 1) % 256;
    end
    tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] = BMCD_FRAME_W'(frame);
    tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] = BMCD_TICK_W'(value);
    return tag;
  endfunction

  // Signed unit distance from a to b, frame difference taken modulo 256
  function int unit_compare(bit [BMCD_TAG_W-1:0] a, bit [BMCD_TAG_W-1:0] b);
    int frames;
    int unit_a;
    int unit_b;
    frames = int'(a[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]) - int'(b[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]);
    frames = ((frames % 256) + 256) % 256;
    if (frames >= 128) frames -= 256;
    unit_a = int'(a[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) / BMCD_UNIT_TICKS;
    unit_b = int'(b[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) / BMCD_UNIT_TICKS;
    if (frames != 0) return frames;
    return unit_a - unit_b;
  endfunction

  function int marker_lead(bit [BMCD_DESC_W-1:0] desc);
    return (bmcd_desc_fields::kind(desc) == BMCD_TYPE_DATA) ? marker_lead_data : 8;
  endfunction

  // Switch tick Q and marker tick R of a descriptor
  function bit [BMCD_TAG_W-1:0] switch_tag(bit [BMCD_DESC_W-1:0] desc);
    int rate;
    int symbol_ticks;
    rate = effective_rate(bmcd_desc_fields::rate(desc));
    symbol_ticks = 2 << rate;
    return tag_shift(
        bmcd_desc_fields::frame(
            desc
        ),
        bmcd_desc_fields::start(
            desc
        ),
        -(marker_lead(
            desc
        ) * symbol_ticks + chain_delay(
            rate) - 12 - 12)
    );
  endfunction

  function bit [BMCD_TAG_W-1:0] marker_tag(bit [BMCD_DESC_W-1:0] desc);
    int rate;
    int symbol_ticks;
    rate = effective_rate(bmcd_desc_fields::rate(desc));
    symbol_ticks = 2 << rate;
    return tag_shift(
        bmcd_desc_fields::frame(
            desc
        ),
        bmcd_desc_fields::start(
            desc
        ),
        chain_delay(
            rate
        ) - marker_lead(
            desc) * symbol_ticks
    );
  endfunction

  function bmcd_post_beat marker_beat(int s, bit [BMCD_DESC_W-1:0] desc);
    bmcd_post_beat beat;
    beat = new();
    beat.marker = 1;
    beat.slot = s;
    beat.tag = tag_shift(bmcd_desc_fields::frame(desc), bmcd_desc_fields::start(desc), 0);
    beat.rate = effective_rate(bmcd_desc_fields::rate(desc));
    beat.desc = desc;
    markers++;
    return beat;
  endfunction

  // Boundary B half a symbol ahead of the first symbol
  function bit [BMCD_TAG_W-1:0] boundary_tag(bit [BMCD_DESC_W-1:0] desc);
    int symbol_ticks;
    symbol_ticks = 2 << effective_rate(bmcd_desc_fields::rate(desc));
    return tag_shift(bmcd_desc_fields::frame(desc), bmcd_desc_fields::start(desc),
                     12 - symbol_ticks / 2);
  endfunction

  // Symbols on the air, with the preamble and unique word of a build A data burst
  function int span_symbols(bit [BMCD_DESC_W-1:0] desc);
    if (bmcd_desc_fields::kind(desc) == BMCD_TYPE_DATA)
      return header_symbols + bmcd_desc_fields::length(desc);
    return bmcd_desc_fields::length(desc);
  endfunction

  // Release E after the output half a symbol past the last symbol
  function bit [BMCD_TAG_W-1:0] release_tag(bit [BMCD_DESC_W-1:0] desc);
    int rate;
    int symbol_ticks;
    rate = effective_rate(bmcd_desc_fields::rate(desc));
    symbol_ticks = 2 << rate;
    return tag_shift(bmcd_desc_fields::frame(desc), bmcd_desc_fields::start(desc),
                     (span_symbols(desc) - 1) * symbol_ticks + symbol_ticks / 2 +
                         chain_delay(rate));
  endfunction

  // Signed tick distance from b to a, frame difference taken modulo 256, over the lengths of the
  // frames in between
  function longint tick_compare(bit [BMCD_TAG_W-1:0] a, bit [BMCD_TAG_W-1:0] b);
    int frames;
    int frame;
    longint distance;
    frames = int'(a[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]) - int'(b[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]);
    frames = ((frames % 256) + 256) % 256;
    if (frames > 128) return -tick_compare(b, a);
    distance = longint'(a[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) - b[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
    frame = int'(b[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]);
    for (int i = 0; i < frames; i++) distance += length_of(frame + i);
    return distance;
  endfunction

  // Descriptor from plan, stored at once, for a model not run cycle by cycle
  function void write_descriptor(bit [BMCD_DESC_W-1:0] desc);
    int s;
    s = bmcd_desc_fields::slot(desc);
    if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE]) begin
      enqueue(s, desc, queue_cycle);
      return;
    end
    if (slots[s].next_pending) begin
      erase_pending(s, queue_cycle);
      replaced++;
    end
    set_pending(s, desc);
  endfunction

  // Next descriptor with its frequency word, looked up at its arrival
  function void set_pending(int s, bit [BMCD_DESC_W-1:0] desc);
    bmcd_post_slot state;
    int terminal;
    state = slots[s];
    terminal = bmcd_desc_fields::terminal(desc);
    state.next_desc = desc;
    state.next_pending = 1;
    state.next_frequency = term_error[terminal] ? 0 : term_frequency[terminal];
    if (term_error[terminal]) state.next_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b1;
  endfunction

  // Pending descriptor into the lane's erasure queue with ERASE added, the slot's context kept
  function void erase_pending(int s, longint queued);
    enqueue(s, pending_erasure(s), queued);
    slots[s].next_pending = 0;
  endfunction

  function bit [BMCD_DESC_W-1:0] pending_erasure(int s);
    bit [BMCD_DESC_W-1:0] desc;
    desc = slots[s].next_desc;
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    return desc;
  endfunction

  // Pending descriptors of the lane's slots outside the unit whose start unit has come, for a
  // model not run cycle by cycle. Slots marked for a flush are left to their flush block.
  function void expire(int l, bmcd_post_unit unit);
    if (current_unit[l] == null) return;
    for (int s = 32 * l; s < 32 * (l + 1); s++) begin
      if (unit.slot_enable[s] || !slots[s].next_pending || slots[s].flushes > 0) continue;
      if (unit_compare(current_tag[l], pending_start(s)) < 0) continue;
      erase_pending(s, -1);
      expired++;
    end
  endfunction

  function bit [BMCD_TAG_W-1:0] pending_start(int s);
    return tag_shift(bmcd_desc_fields::frame(slots[s].next_desc),
                     bmcd_desc_fields::start(slots[s].next_desc), 0);
  endfunction

  // Descriptor reaching its store in a cycle
  function void add_store(bit [BMCD_DESC_W-1:0] desc, longint cycle);
    int place;
    place = store_cycle.size();
    while (place > 0 && store_cycle[place-1] > cycle) place--;
    store_cycle.insert(place, cycle);
    store_desc.insert(place, desc);
  endfunction

  // Unit reaching the lanes in its arrival cycle
  function void add_unit(bmcd_post_unit unit);
    int place;
    place = arriving.size();
    while (place > 0 && arriving[place-1].arrival > unit.arrival) place--;
    arriving.insert(place, unit);
  endfunction

  function void add_relock(longint cycle);
    relock_cycle.push_back(cycle);
  endfunction

  // Run every cycle up to a target. Within a cycle the scheduled bit changes come first, then
  // the lane reads, a re-lock, a unit arrival, the stores, the expiries of the checks made three
  // cycles before, a new check and the erasure markers whose leave cycle is settled.
  function void advance(longint target, ref bmcd_post_beat beats[2][$]);
    bit stored;
    if (now_cycle < 0) now_cycle = target - 1;
    for (longint c = now_cycle + 1; c <= target; c++) begin
      apply_scheduled(c);

      // Read slots for their blocks
      for (int l = 0; l < 2; l++) begin
        if (lane_waiting[l] != null && lane_done(l) && lane_end[l] < c)
          take(l, lane_waiting[l], c, beats[l]);
        if (current_unit[l] != null && lane_handed[l] >= 0)
          run_lane(l, int'(c - lane_handed[l]), beats[l]);
      end

      while (relock_cycle.size() > 0 && relock_cycle[0] <= c) begin
        void'(relock_cycle.pop_front());
        relock_now(c);
      end
      while (arriving.size() > 0 && arriving[0].arrival <= c)
        arrive(arriving.pop_front(), c, beats);

      stored = 0;
      while (store_cycle.size() > 0 && store_cycle[0] <= c) begin
        void'(store_cycle.pop_front());
        store(store_desc.pop_front(), c);
        stored = 1;
      end

      resolve_checks(c);
      if (!stored && last_arrival != c) make_check(c);
      for (int l = 0; l < 2; l++) place_erasures(l, c, c + LANE_LATENCY + 5, beats[l]);
    end
    if (target > now_cycle) now_cycle = target;
  endfunction

  function void apply_scheduled(longint c);
    foreach (clear_at[s]) begin
      if (debt_set_at[s] == c) owes_flush[s] = 1;
      if (debt_end_at[s] == c) owes_flush[s] = 0;
      if (clear_at[s] == c) begin
        slots[s].next_pending = 0;
        clear_at[s] = -1;
      end
    end
  endfunction

  // Flush debt ends in the cycle after the decision of a flush block or of a block that takes a
  // pending descriptor, also when the flush block finds nothing pending
  function void debt_at_block(int s, longint read, bit flush_block, bit took);
    if (took || flush_block) debt_end_at[s] = read + 3;
  endfunction

  // Flush debt set from the cycle after a re-lock for a slot with its pending bit set, unless a
  // block took the descriptor in the re-lock cycle itself
  function void debt_at_relock(int s, longint relock);
    if (!slots[s].next_pending) return;
    if (clear_by_block[s] && clear_at[s] == relock + 1) return;
    debt_set_at[s] = relock + 1;
  endfunction

  // Unit arrival. The expiry checks note the slots at once, and each lane takes the unit now or
  // keeps it until its last block ends.
  function void arrive(bmcd_post_unit unit, longint c, ref bmcd_post_beat beats[2][$]);
    bit found;
    last_arrival = c;
    found = 0;
    for (int k = 0; k < BMCD_UNIT_TICKS; k++)
      if (unit.written[k] && !found) begin
        noted_tag = unit.tag[k];
        found = 1;
      end
    foreach (noted[s])
      noted[s] = found && slots[s].next_pending && !owes_flush[s] &&
          !(unit.slot_enable[s] && unit.lane_enable[s]);

    for (int l = 0; l < 2; l++) begin
      if (lane_waiting[l] != null) lane_skips++;
      lane_waiting[l] = null;
      if (lane_done(l) && lane_end[l] < c) take(l, unit, c, beats[l]);
      else begin
        lane_waiting[l] = unit;
        lane_waits++;
      end
    end
  endfunction

  function void take(int l, bmcd_post_unit unit, longint handed, ref bmcd_post_beat beats[$]);
    lane_waiting[l] = null;
    start_lane(l, unit, beats);
    lane_handed[l] = handed;
  endfunction

  // Store of a descriptor. A pending one is replaced and erased, unless a block that decides in
  // this cycle or the next two took it, whose clear of the pending bit is then dropped.
  function void store(bit [BMCD_DESC_W-1:0] desc, longint c);
    int s;
    int l;
    s = bmcd_desc_fields::slot(desc);
    l = s / 32;
    if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE]) begin
      lane_blocked[l] = c;
      enqueue(s, desc, c + 3);
      return;
    end
    if (slots[s].next_pending) begin
      lane_blocked[l] = c;
      if (clear_by_block[s] && clear_at[s] > c && clear_at[s] <= c + 3) clear_at[s] = -1;
      else begin
        enqueue(s, pending_erasure(s), c + 3);
        replaced++;
      end
    end
    stored_at[s] = c;
    set_pending(s, desc);
  endfunction

  // Expiry check in a cycle with no arrival and no store, to the lowest noted slot whose lane
  // can take one
  function void make_check(longint c);
    int l;
    foreach (noted[s]) begin
      if (!noted[s]) continue;
      l = s / 32;
      if (queue_holds(l, c) || c - lane_checked[l] <= 3 || c - lane_blocked[l] <= 3) continue;
      noted[s] = 0;
      lane_checked[l] = c;
      check_slot.push_back(s);
      check_cycle.push_back(c);
      check_due.push_back(slots[s].next_pending && unit_compare(noted_tag, pending_start(s)) >= 0);
      return;
    end
  endfunction

  // Expiry three cycles after its check, dropped by a store, a block read, an arrival or a
  // flush debt in between
  function void resolve_checks(longint c);
    int s;
    longint checked;
    while (check_cycle.size() > 0 && check_cycle[0] + 3 <= c) begin
      s = check_slot.pop_front();
      checked = check_cycle.pop_front();
      if (!check_due.pop_front()) continue;
      if (!slots[s].next_pending || stored_at[s] > checked || read_at[s] > checked ||
          last_arrival > checked || owes_flush[s])
        continue;
      enqueue(s, pending_erasure(s), c);
      clear_at[s] = c + 1;
      clear_by_block[s] = 0;
      expired++;
    end
  endfunction

  // Whether a lane's erasure queue holds an entry in a cycle
  function bit queue_holds(int l, longint cycle);
    while (held_leave[l].size() > 0 && held_leave[l][0] <= cycle) begin
      void'(held_queued[l].pop_front());
      void'(held_leave[l].pop_front());
    end
    foreach (held_queued[l][i]) if (held_queued[l][i] < cycle) return 1;
    return erasures[l].size() > 0 && erasures[l][0].queued >= 0 && erasures[l][0].queued < cycle;
  endfunction

  // Re-lock: flush marks and debts, and descriptors received but not yet stored are erased at
  // their store
  function void relock_now(longint c);
    relock();
    foreach (slots[s]) debt_at_relock(s, c);
    foreach (store_desc[i]) begin
      if (!store_desc[i][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] &&
          term_error[bmcd_desc_fields::terminal(store_desc[i])])
        store_desc[i][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b1;
      store_desc[i][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      store_desc[i][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    end
  endfunction

  // Erasure marker into its lane's queue, kept in order of queue entry
  function void enqueue(int s, bit [BMCD_DESC_W-1:0] desc, longint queued);
    bmcd_post_beat beat;
    beat = marker_beat(s, desc);
    beat.queued = queued;
    insert_erasure(s / 32, beat);
  endfunction

  function void insert_erasure(int l, bmcd_post_beat beat);
    int place;
    place = erasures[l].size();
    while (exact_erasures && place > 0 && erasures[l][place-1].queued > beat.queued) place--;
    erasures[l].insert(place, beat);
  endfunction

  // Erasure markers of a lane whose leave cycle is now known. The caller gives the latest queue
  // entry cycle that every write and expiry made so far covers, and the latest output cycle up to
  // which every lane beat is already placed.
  function void place_erasures(int l, longint entered_by, longint placed_by,
                               ref bmcd_post_beat beats[$]);
    longint leave;
    longint bound;
    while (erasures[l].size() > 0 && erasures[l][0].queued >= 0 &&
           erasures[l][0].queued <= entered_by) begin
      leave = erasures[l][0].queued + 2;
      if (leave <= erasure_last[l]) leave = erasure_last[l] + 1;
      while (lane_sent[l].exists(leave)) leave++;
      if (leave > placed_by) break;
      erasures[l][0].leave = leave;
      erasure_last[l] = leave;
      held_queued[l].push_back(erasures[l][0].queued);
      held_leave[l].push_back(leave);
      beats.push_back(erasures[l].pop_front());
    end

    // Forget output cycles that no erasure can take any more. An entry still to come can go
    // ahead of the waiting ones.
    bound = entered_by + 3;
    if (erasures[l].size() > 0 && erasures[l][0].queued + 2 < bound)
      bound = erasures[l][0].queued + 2;
    if (bound <= erasure_last[l]) bound = erasure_last[l] + 1;
    while (lane_sent[l].first(leave) && leave < bound) lane_sent[l].delete(leave);
  endfunction

  // Rotator for one sample, advances the NCO
  function void rotate(bmcd_post_slot state, int word, int x_i, int x_q, output int y_i,
                       output int y_q);
    int angle;
    int index;
    int quadrant;
    int r;
    longint cosine;
    longint sine_value;
    angle = (word + (state.phase >> 6)) % 65536;
    index = ((angle + 16) >> 5) % 2048;
    quadrant = index / 512;
    r = index % 512;
    case (quadrant)
      0: begin
        cosine = sine[512-r];
        sine_value = sine[r];
      end
      1: begin
        cosine = -sine[r];
        sine_value = sine[512-r];
      end
      2: begin
        cosine = -sine[512-r];
        sine_value = -sine[r];
      end
      default: begin
        cosine = sine[r];
        sine_value = -sine[512-r];
      end
    endcase
    y_i = int'(bmcd_sat(bmcd_rnd(x_i * cosine + x_q * sine_value, 15), 16));
    y_q = int'(bmcd_sat(bmcd_rnd(x_q * cosine - x_i * sine_value, 15), 16));
    state.phase = (state.phase + state.frequency) & ((1 << 22) - 1);
  endfunction

  // Mark every slot holding a descriptor for a flush at the next hand-over
  function void relock();
    foreach (slots[s]) begin
      if (!slots[s].written && !slots[s].next_pending) continue;
      slots[s].flushes = 1;
    end
  endfunction

  // Flush block, the current and then the next descriptor as markers, no samples, slot closed
  function void flush(int s, ref bmcd_post_beat beats[$]);
    bmcd_post_slot state;
    bit [BMCD_DESC_W-1:0] desc;
    int sent;
    state = slots[s];
    sent = 0;
    state.flushes--;
    state.open = 0;
    state.sent_open = 0;
    state.written = 1;
    if (state.current_valid) begin
      desc = state.current_desc;
      desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      if (state.marker_pending) desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
      beats.push_back(marker_beat(s, desc));
      beats[$].position = sent;
      sent++;

      // Rate, NCO and filter histories stay
      state.current_valid = 0;
      state.marker_pending = 0;
      state.word_pending = 0;
    end
    if (state.next_pending) begin
      desc = state.next_desc;
      desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
      beats.push_back(marker_beat(s, desc));
      beats[$].position = sent;
      state.next_pending = 0;
    end
  endfunction

  // Process a unit, beats of each lane in order
  function void process_unit(bmcd_post_unit unit, ref bmcd_post_beat lane[2][$]);
    start_unit(unit, lane);
    run_lanes(LANE_SPAN, lane);
  endfunction

  function void start_unit(bmcd_post_unit unit, ref bmcd_post_beat lane[2][$]);
    for (int l = 0; l < 2; l++) start_lane(l, unit, lane[l]);
  endfunction

  function void run_lanes(int limit, ref bmcd_post_beat lane[2][$]);
    for (int l = 0; l < 2; l++) run_lane(l, limit, lane[l]);
  endfunction

  // One lane takes a unit at its hand-over. Its list holds the slots enabled when the unit
  // arrived and those marked for a flush now.
  function void start_lane(int l, bmcd_post_unit unit, ref bmcd_post_beat beats[$]);
    bit found;
    found = 0;
    for (int k = 0; k < BMCD_UNIT_TICKS; k++)
      if (unit.written[k] && !found) begin
        current_tag[l] = unit.tag[k];
        found = 1;
      end
    current_unit[l] = found ? unit : null;
    if (!exact_erasures) begin
      expire(l, unit);
      foreach (erasures[l][i]) beats.push_back(erasures[l][i]);
      erasures[l].delete();
      lane_handed[l] = -1;
    end
    for (int s = 32 * l; s < 32 * (l + 1); s++)
      listed[s] = (unit.slot_enable[s] && unit.lane_enable[s]) || slots[s].flushes > 0 ||
          owes_marker(s);
    lane_slot[l] = 32 * l;
    lane_read[l] = LANE_FIRST_READ;
    lane_take[l] = LANE_FIRST_TAKE;
    lane_finish[l] = -1;
  endfunction

  // Slot that has switched to a burst whose opening marker is still owed
  function bit owes_marker(int s);
    return slots[s].current_valid && slots[s].marker_pending;
  endfunction

  // Erase block of a slot that owes its marker in a unit that does not enable it. Once the unit
  // holding the burst's start has come, the current descriptor leaves as a marker with ERASE.
  function void erase_block(int s, bit [BMCD_TAG_W-1:0] unit_tag, ref bmcd_post_beat beats[$]);
    bmcd_post_slot state;
    bit [BMCD_DESC_W-1:0] desc;
    state = slots[s];
    state.written = 1;
    state.open = 0;
    state.sent_open = 0;
    if (!owes_marker(s)) return;
    desc = state.current_desc;
    if (unit_compare(unit_tag, tag_shift(bmcd_desc_fields::frame(desc),
                                         bmcd_desc_fields::start(desc), 0)) < 0)
      return;
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    beats.push_back(marker_beat(s, desc));
    beats[$].position = 0;
    erased_owed++;

    // Rate, NCO and filter histories stay, as in a flush block
    state.current_valid = 0;
    state.marker_pending = 0;
    state.word_pending = 0;
  endfunction

  // Whether the lane has gone through every slot of its unit
  function bit lane_done(int l);
    return current_unit[l] == null || lane_slot[l] >= 32 * (l + 1);
  endfunction

  // Slots of the lane's list in increasing order whose context read comes at or before a cycle
  // counted from the hand-over. A slot's read follows the previous block's take by one cycle, so
  // a flush mark set later reaches only the slots read after it.
  function void run_lane(int l, int limit, ref bmcd_post_beat beats[$]);
    int s;
    int first_beat;
    int cost;
    bit was_pending;
    bit flush_block;
    bit erasing;
    bit took;
    longint read;
    if (current_unit[l] == null) return;
    while (lane_slot[l] < 32 * (l + 1)) begin
      s = lane_slot[l];

      // A slot outside the lane's list takes no lane cycle and is closed. One marked after the
      // hand-over is flushed at the next one.
      if (!listed[s]) begin
        lane_slot[l]++;
        slots[s].sent_open = 0;
        if (slots[s].flushes > 0) continue;
        block_listed = 0;
        if (current_unit[l].slot_enable[s]) block(s, current_unit[l], current_tag[l], beats);
        else slots[s].open = 0;
        block_listed = 1;
        continue;
      end
      if (lane_read[l] > limit) break;
      lane_slot[l]++;
      first_beat = beats.size();
      was_pending = slots[s].next_pending;
      flush_block = slots[s].flushes > 0;
      erasing = !flush_block &&
          !(current_unit[l].slot_enable[s] && current_unit[l].lane_enable[s]);
      if (flush_block) begin
        flush(s, beats);
        cost = FLUSH_CYCLES;
        lane_finish[l] = lane_take[l] + 1 + beats.size() - first_beat;
      end else if (erasing) begin
        erase_block(s, current_tag[l], beats);
        cost = FLUSH_CYCLES;
        lane_finish[l] = lane_take[l] + 1 + beats.size() - first_beat;
      end else begin
        block(s, current_unit[l], current_tag[l], beats);
        cost = BMCD_UNIT_TICKS;
        foreach (beats[b]) if (b >= first_beat && beats[b].marker) cost++;
        lane_finish[l] = lane_take[l] + cost;
      end
      foreach (beats[b])
        if (b >= first_beat) begin
          beats[b].lane_cycle = lane_take[l] + 1 + beats[b].position;
          if (lane_handed[l] >= 0 && !beats[b].skipped) begin
            beats[b].leave = lane_handed[l] + beats[b].lane_cycle + LANE_LATENCY;
            if (exact_erasures) lane_sent[l][beats[b].leave] = 1;
          end
        end
      if (lane_handed[l] >= 0) lane_end[l] = lane_handed[l] + lane_finish[l];

      // Keep a taken descriptor pending until the block's decision, where a store can still
      // drop the clear
      if (exact_erasures && lane_handed[l] >= 0 && !erasing) begin
        read = lane_handed[l] + lane_read[l];
        read_at[s] = read;
        took = was_pending && !slots[s].next_pending;
        if (took) begin
          slots[s].next_pending = 1;
          clear_at[s] = read + 3;
          clear_by_block[s] = 1;
        end
        debt_at_block(s, read, flush_block, took);
      end
      lane_read[l] = lane_take[l] + 1;
      lane_take[l] += cost;
    end
  endfunction

  function void block(int s, bmcd_post_unit unit, bit [BMCD_TAG_W-1:0] unit_tag,
                      ref bmcd_post_beat beats[$]);
    bmcd_post_slot state;
    bit [BMCD_TAG_W-1:0] due;
    int marker_position;
    int rate;
    int word;
    int x_i;
    int x_q;
    int y_i;
    int y_q;
    int v_i;
    int v_q;
    int out_i;
    int out_q;
    int tick;
    int frame;
    int word_position;
    int new_rate;
    bit [BMCD_TAG_W-1:0] boundary;
    bit [BMCD_TAG_W-1:0] release_time;
    bit filtered;
    bit switched;
    bmcd_post_beat beat;
    state = slots[s];
    if (block_listed) state.written = 1;
    marker_position = -1;
    word_position = -1;
    switched = 0;

    // Switch at Q, but never over a marker or word still owed
    if (state.next_pending && !state.marker_pending && !state.word_pending &&
        unit_compare(unit_tag, switch_tag(state.next_desc)) >= 0) begin
      boundary = boundary_tag(state.next_desc);
      if (state.current_valid) release_time = release_tag(state.current_desc);
      new_rate = effective_rate(bmcd_desc_fields::rate(state.next_desc));
      if (new_rate != state.rate) begin
        state.open = 0;
        state.sent_open = 0;
      end
      state.word_next = state.next_frequency;
      if (!state.current_valid || unit_compare(unit_tag, boundary) > 0 ||
          unit_compare(unit_tag, release_time) > 0)
        word_position = 0;
      else begin
        state.word_pending = 1;
        state.word_time = (tick_compare(boundary, release_time) <= 0) ? boundary : release_time;
      end
      state.current_desc = state.next_desc;
      state.current_valid = 1;
      state.next_pending = 0;
      state.rate = new_rate;
      state.marker_pending = 1;
      switched = 1;
    end

    // Word at its tick position, or from beat 0 once its time has passed. A word set pending by
    // this block's own switch waits for the slot's next block, even when its time is in this unit.
    if (state.word_pending && !switched) begin
      if (unit_compare(unit_tag, state.word_time) > 0) word_position = 0;
      else if (unit_compare(unit_tag, state.word_time) == 0)
        word_position = int'(state.word_time[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) % BMCD_UNIT_TICKS;
      if (word_position >= 0) state.word_pending = 0;
    end

    // Marker at its tick position, or first if already passed
    if (state.marker_pending) begin
      due = marker_tag(state.current_desc);
      if (unit_compare(unit_tag, due) > 0) marker_position = 0;
      else if (unit_compare(unit_tag, due) == 0)
        marker_position = int'(due[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) % BMCD_UNIT_TICKS;
      if (marker_position >= 0) state.marker_pending = 0;
    end

    rate = state.rate;
    word = slot_phase[s];
    for (int k = 0; k < BMCD_UNIT_TICKS; k++) begin
      if (k == marker_position) begin
        beats.push_back(marker_beat(s, state.current_desc));
        beats[$].position = k;
        beats[$].skipped = !block_listed;
        if (!block_listed) markers_skipped++;
        state.open = 1;
        state.sent_open = block_listed;
      end
      // The sample at the word position is rotated before the new word's first increment
      if (k == word_position) state.frequency = state.word_next;
      if (!unit.written[k]) continue;

      // Corner-turn scaling and rotation
      x_i = int'(bmcd_sat(bmcd_rnd(unit.x_re[k][s], 2), 16));
      x_q = int'(bmcd_sat(bmcd_rnd(unit.x_im[k][s], 2), 16));
      rotate(state, word, x_i, x_q, y_i, y_q);
      tick = int'(unit.tag[k][BMCD_TAG_TICK_LSB+:BMCD_TICK_W]);
      frame = int'(unit.tag[k][BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]);

      // Halfbands at the phases that land on the symbol grid
      filtered = 1;
      v_i = y_i;
      v_q = y_q;
      if (rate >= 1) begin
        state.hb1.step(v_i, v_q, v_i, v_q);
        filtered = (((tick - 12 - BMCD_HB1_DELAY) % 2) + 2) % 2 == 0;
      end
      if (rate >= 2 && filtered) begin
        state.hb2.step(v_i, v_q, v_i, v_q);
        filtered = (((tick - 12 - BMCD_HB1_DELAY - 2 * BMCD_HB2_DELAY) % 4) + 4) % 4 == 0;
      end
      if (!filtered) continue;

      state.rrc.step(v_i, v_q, out_i, out_q);
      if (!state.open) continue;
      beat = new();
      beat.slot = s;
      beat.tag = tag_shift(frame, tick, -chain_delay(rate));
      beat.rate = rate;
      beat.on_time = (beat.tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] % (2 << rate)) == 0;
      beat.data_i = out_i;
      beat.data_q = out_q;
      beat.saturated = unit.saturated[k];
      beat.coef_error = unit.coef_error[k];
      beat.desc = '0;
      beat.skipped = !block_listed || !state.sent_open;
      beat.position = (marker_position >= 0 && k >= marker_position) ? k + 1 : k;
      beats.push_back(beat);
      samples++;
    end
  endfunction

endclass
