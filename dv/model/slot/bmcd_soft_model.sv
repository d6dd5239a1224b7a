// Soft output reference model

// One soft-burst record as 64-bit beats
class bmcd_soft_record;
  int slot;
  int frame;
  int time_slot;
  int cause;
  // The buffer may or may not have been full for one of its words, so overflow is possible too
  bit overflow_possible;
  // Dropped at the full record queue, or perhaps dropped where the beat's cycle is not known
  bit dropped;
  bit drop_possible;
  bit [63:0] beats[$];

  function string describe();
    return $sformatf(
        "record slot %0d frame %0d time slot %0d cause %0d, %0d beats",
        slot,
        frame,
        time_slot,
        cause,
        beats.size()
    );
  endfunction
endclass

// LLR beats of each slot and tlast beats as transferred at the soft output, per reset epoch
class bmcd_soft_releases;
  longint edges[int][BMCD_SLOTS][$];
  // tlast transfers, and how many of the records up to each had a cause other than plan error
  longint last_edges[int][$];
  int last_others[int][$];
  // Causes of the records seen, by epoch and record key
  int causes[string];
  longint observed_until;

  function new();
    observed_until = -1;
  endfunction

  function void add(int epoch, int slot, longint edge_index);
    edges[epoch][slot].push_back(edge_index);
  endfunction

  function void complete(int epoch, longint edge_index, bit plan_error);
    int others;
    others = (last_others.exists(epoch) && last_others[epoch].size() > 0) ?
        last_others[epoch][$] : 0;
    last_edges[epoch].push_back(edge_index);
    last_others[epoch].push_back(others + int'(!plan_error));
  endfunction

  // Records completed up to an edge, all of them and those whose cause is not plan error
  function void completed(int epoch, longint edge_index, output longint all, output longint others);
    int low;
    int high;
    int middle;
    all = 0;
    others = 0;
    if (!last_edges.exists(epoch)) return;
    low = 0;
    high = last_edges[epoch].size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (last_edges[epoch][middle] <= edge_index) low = middle + 1;
      else high = middle;
    end
    all = low;
    if (low > 0) others = last_others[epoch][low-1];
  endfunction

  // LLR beats of a slot transferred up to an edge, or far more when that edge is not yet seen
  function longint released(int epoch, int slot, longint edge_index);
    int low;
    int high;
    int middle;
    if (edge_index > observed_until) return longint'(1) << 40;
    if (!edges.exists(epoch)) return 0;
    low = 0;
    high = edges[epoch][slot].size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (edges[epoch][slot][middle] <= edge_index) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction
endclass

// Overflow verdict of a burst
typedef enum int {
  SOFT_ROOM,
  SOFT_MAYBE_FULL,
  SOFT_FULL
} bmcd_soft_space_e;

class bmcd_soft_slot;
  bit [BMCD_DESC_W-1:0] desc;
  bit open;
  byte llr[$];
  bmcd_soft_space_e overflow;
  // Words of the open burst surely and perhaps written
  int written_low;
  int written_high;
  // Words the slot holds until their LLR beats leave, bounds over the undecided words
  longint held_low;
  longint held_high;
  // Closed bursts that may have overflowed, until their record shows at the output
  string maybe_keys[$];
  int maybe_words[$];
endclass

class bmcd_soft_model;
  localparam int SLOT_WORDS = 256;
  localparam int QUEUE_RECORDS = 384;
  localparam int QUEUE_OTHERS = 256;
  // Output transfers up to this many cycles after a beat's input cycle count for its tests
  localparam int SEEN_AHEAD = 7;
  int llr_scale;
  int esn0_threshold;
  int sat_threshold;
  bmcd_soft_slot slots[BMCD_SLOTS];
  int stat_records;
  int stat_causes[8];
  // Output transfers seen, for the space test
  bmcd_soft_releases releases;
  int epoch;
  int undecided;
  // Records queued since reset, all and those whose cause is not plan error, and drops
  longint queued_all;
  longint queued_others;
  int stat_dropped;
  int drops_undecided;
  // Tests made before the output was seen that far
  int unseen;

  function new(int llr_scale = 1024, int esn0_threshold = 0, int sat_threshold = 256);
    this.llr_scale = llr_scale;
    this.esn0_threshold = esn0_threshold;
    this.sat_threshold = sat_threshold;
    releases = null;
    epoch = 0;
    reset();
  endfunction

  // Space test of a word completed by a beat. The test sees every LLR beat of the slot
  // transferred up to 7 cycles after the beat's input cycle, which lies within the beat's times.
  function void word_done(int slot, bmcd_vv_beat beat);
    bmcd_soft_slot state;
    longint most;
    longint least;
    state = slots[slot];
    if (releases == null) begin
      state.written_low++;
      state.written_high++;
      return;
    end
    resolve(slot);
    if (beat.time_last + SEEN_AHEAD > releases.observed_until) unseen++;
    most = state.held_high - releases.released(epoch, slot, beat.time_first + SEEN_AHEAD);
    least = state.held_low - releases.released(epoch, slot, beat.time_last + SEEN_AHEAD);
    if (least >= SLOT_WORDS) begin
      state.overflow = SOFT_FULL;
      return;
    end
    if (most < SLOT_WORDS) begin
      state.written_low++;
      state.written_high++;
      state.held_low++;
      state.held_high++;
      return;
    end
    if (state.overflow == SOFT_ROOM) state.overflow = SOFT_MAYBE_FULL;
    state.written_high++;
    state.held_high++;
  endfunction

  // Bursts that may have overflowed settle once their record shows the cause
  function void resolve(int slot);
    bmcd_soft_slot state;
    string key;
    state = slots[slot];
    for (int i = state.maybe_keys.size() - 1; i >= 0; i--) begin
      key = state.maybe_keys[i];
      if (!releases.causes.exists(key)) continue;
      if (releases.causes[key] == BMCD_CAUSE_OVERFLOW) state.held_high -= state.maybe_words[i];
      else state.held_low += state.maybe_words[i];
      state.maybe_keys.delete(i);
      state.maybe_words.delete(i);
    end
  endfunction

  // The open burst's words leave the buffer without LLR beats
  function void release_open(int slot);
    bmcd_soft_slot state;
    state = slots[slot];
    state.held_low -= state.written_high;
    state.held_high -= state.written_low;
    if (state.held_low < 0) state.held_low = 0;
  endfunction

  function void reset();
    foreach (slots[s]) begin
      slots[s] = new();
      slots[s].open = 0;
      slots[s].overflow = SOFT_ROOM;
      slots[s].written_low = 0;
      slots[s].written_high = 0;
      slots[s].held_low = 0;
      slots[s].held_high = 0;
    end
    undecided = 0;
    queued_all = 0;
    queued_others = 0;
    stat_dropped = 0;
    drops_undecided = 0;
    unseen = 0;
    stat_records = 0;
    foreach (stat_causes[c]) stat_causes[c] = 0;
  endfunction

  static function longint half(longint z);
    return (181 * z) >>> 8;
  endfunction

  // Metric of a symbol against point q
  static function longint metric(longint x, longint y, int q, int points);
    if (points == 4)
      case (q)
        0: return x;
        1: return y;
        2: return -x;
        default: return -y;
      endcase
    case (q)
      0: return x;
      1: return half(x + y);
      2: return y;
      3: return half(y - x);
      4: return -x;
      5: return half(-x - y);
      6: return -y;
      default: return half(x - y);
    endcase
  endfunction

  // LLRs of one symbol beat, bit B-1 first
  function void llrs(bmcd_vv_beat beat, ref byte out[$]);
    int points;
    int bits;
    longint best0[3];
    longint best1[3];
    longint pair;
    longint value;
    int n;
    int gray;
    points = (beat.modulation == BMCD_MOD_8PSK) ? 8 : 4;
    bits   = (points == 8) ? 3 : 2;
    for (int j = 0; j < 3; j++) begin
      best0[j] = -(longint'(1) << 40);
      best1[j] = -(longint'(1) << 40);
    end
    for (int p = 0; p < points; p++)
    for (int q = 0; q < points; q++) begin
      pair = metric(bmcd_sext(beat.previous_x, 16), bmcd_sext(beat.previous_y, 16), p, points) +
          metric(bmcd_sext(beat.current_x, 16), bmcd_sext(beat.current_y, 16), q, points);
      n = (q - p + points) % points;
      gray = n ^ (n >> 1);
      for (int j = 0; j < bits; j++)
      if (gray[j]) begin
        if (pair > best1[j]) best1[j] = pair;
      end else if (pair > best0[j]) best0[j] = pair;
    end
    for (int j = bits - 1; j >= 0; j--) begin
      value = ((best0[j] - best1[j]) * llr_scale + 2048) >>> 12;
      if (value > 127) value = 127;
      if (value < -127) value = -127;
      out.push_back(byte'(value));
    end
  endfunction

  function bmcd_soft_record header(bit [BMCD_DESC_W-1:0] desc, int cause, int esn0, int marked,
                                   bit coef_error, int llr_count);
    bmcd_soft_record record;
    bit [63:0] word0;
    bit [63:0] word1;
    bit [3:0] flags;
    flags = 4'(bmcd_desc_fields::flags(desc));
    if (coef_error) flags[BMCD_FLAG_COEF_ERROR] = 1'b1;
    word0 = '0;
    word0[5:0] = 6'(bmcd_desc_fields::slot(desc));
    word0[7:6] = 2'(bmcd_desc_fields::rate(desc));
    word0[9:8] = 2'(bmcd_desc_fields::modulation(desc));
    word0[18:10] = 9'(bmcd_desc_fields::length(desc));
    word0[23:19] = 5'(bmcd_desc_fields::time_slot(desc));
    word0[31:24] = 8'(bmcd_desc_fields::frame(desc));
    word0[43:32] = 12'(bmcd_desc_fields::terminal(desc));
    word0[46:44] = 3'(cause);
    word0[55:48] = 8'(esn0);
    word0[59:56] = flags;
    word1 = '0;
    word1[17:0] = 18'(bmcd_desc_fields::start(desc));
    word1[27:18] = 10'(llr_count);
    word1[40:32] = 9'(marked);
    record = new();
    record.slot = bmcd_desc_fields::slot(desc);
    record.frame = bmcd_desc_fields::frame(desc);
    record.time_slot = bmcd_desc_fields::time_slot(desc);
    record.cause = cause;
    record.overflow_possible = 0;
    record.dropped = 0;
    record.drop_possible = 0;
    record.beats.push_back(word0);
    record.beats.push_back(word1);
    return record;
  endfunction

  // Whether the record queue is full for a beat at the input in a cycle. The records counted
  // are those the model queued before it, less those whose tlast the output sent by then.
  function bit queue_full(longint cycle, bit plan_error);
    longint all;
    longint others;
    if (releases == null) return 0;
    if (cycle + SEEN_AHEAD > releases.observed_until) unseen++;
    releases.completed(epoch, cycle + SEEN_AHEAD, all, others);
    if (queued_all - all >= QUEUE_RECORDS) return 1;
    return !plan_error && queued_others - others >= QUEUE_OTHERS;
  endfunction

  // A record queued at a close or erase beat, or dropped at the full queue
  function void enqueue(bmcd_soft_record record, bmcd_vv_beat beat, ref bmcd_soft_record out[$]);
    bit plan_error;
    bit early;
    bit late;
    plan_error = record.cause == BMCD_CAUSE_PLAN_ERROR;
    early = queue_full(beat.time_first, plan_error);
    late = queue_full(beat.time_last, plan_error);
    if (early != late) begin
      record.drop_possible = 1;
      drops_undecided++;
    end
    if (early && late) begin
      record.dropped = 1;
      stat_dropped++;
      out.push_back(record);
      return;
    end
    queued_all++;
    if (!plan_error) queued_others++;
    stat_records++;
    stat_causes[record.cause]++;
    out.push_back(record);
  endfunction

  // One demodulator beat in, records out in the order they are queued
  function void put(bmcd_vv_beat beat, ref bmcd_soft_record out[$]);
    bmcd_soft_slot state;
    bmcd_soft_record record;
    int flags;
    int cause;
    int bits;
    bit [63:0] word;
    state = slots[beat.slot];
    case (beat.kind)
      BMCD_VV_ERASE: begin
        // Release an open burst that the erase beat names, only its header goes out
        if (state.open && bmcd_desc_fields::frame(state.desc) == bmcd_desc_fields::frame(beat.desc) &&
            bmcd_desc_fields::start(state.desc) == bmcd_desc_fields::start(beat.desc)) begin
          state.open = 0;
          state.llr.delete();
          release_open(beat.slot);
        end
        flags = bmcd_desc_fields::flags(beat.desc);
        cause = flags[BMCD_FLAG_PLAN_ERROR] ? BMCD_CAUSE_PLAN_ERROR :
            flags[BMCD_FLAG_RELOCK] ? BMCD_CAUSE_RELOCK : BMCD_CAUSE_PLAN_ERROR;
        enqueue(header(beat.desc, cause, 0, 0, 0, 0), beat, out);
      end
      BMCD_VV_OPEN: begin
        if (state.open) $fatal(1, "soft model: slot %0d opens twice", beat.slot);
        state.desc = beat.desc;
        state.open = 1;
        state.overflow = SOFT_ROOM;
        state.written_low = 0;
        state.written_high = 0;
        state.llr.delete();
      end
      BMCD_VV_SYMBOL: begin
        if (!state.open) $fatal(1, "soft model: symbol on closed slot %0d", beat.slot);
        bits = (beat.modulation == BMCD_MOD_8PSK) ? 3 : 2;
        llrs(beat, state.llr);
        if (state.llr.size() / 8 != (state.llr.size() - bits) / 8) word_done(beat.slot, beat);
      end
      default: begin
        if (!state.open) $fatal(1, "soft model: close on closed slot %0d", beat.slot);

        // The last word is written at the close when it is partly filled
        if (state.llr.size() % 8 != 0) word_done(beat.slot, beat);
        if (beat.marked > sat_threshold) cause = BMCD_CAUSE_SATURATION;
        else if (beat.esn0 < esn0_threshold) cause = BMCD_CAUSE_NO_SIGNAL;
        else if (state.overflow == SOFT_FULL) cause = BMCD_CAUSE_OVERFLOW;
        else cause = BMCD_CAUSE_NONE;

        record = header(
            state.desc,
            cause,
            beat.esn0,
            beat.marked,
            beat.coef_error,
            (cause == BMCD_CAUSE_NONE) ? state.llr.size() : 0
        );
        if (cause == BMCD_CAUSE_NONE)
          for (int w = 0; w < (state.llr.size() + 7) / 8; w++) begin
            word = '0;
            for (int b = 0; b < 8; b++)
            if (8 * w + b < state.llr.size()) word[8*b+:8] = state.llr[8*w+b];
            record.beats.push_back(word);
          end
        record.overflow_possible = cause == BMCD_CAUSE_NONE && state.overflow == SOFT_MAYBE_FULL;
        undecided += record.overflow_possible;
        state.open = 0;
        enqueue(record, beat, out);

        // Words of a record without LLR beats leave at the close, the others with their beats
        if (cause != BMCD_CAUSE_NONE || record.dropped) release_open(beat.slot);
        else if (state.overflow == SOFT_MAYBE_FULL) begin
          state.held_low -= state.written_high;
          if (state.held_low < 0) state.held_low = 0;
          state.maybe_keys.push_back($sformatf("%0d:%0d/%0d/%0d", epoch,
                                               bmcd_desc_fields::frame(state.desc),
                                               bmcd_desc_fields::time_slot(state.desc), beat.slot));
          state.maybe_words.push_back(state.written_high);
        end
      end
    endcase
  endfunction
endclass
