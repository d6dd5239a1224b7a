// Soft output reference model

// One soft-burst record as 64-bit beats
class bmcd_soft_record;
  int slot;
  int frame;
  int time_slot;
  int cause;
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

class bmcd_soft_slot;
  bit [BMCD_DESC_W-1:0] desc;
  bit open;
  byte llr[$];
  bit overflow;
endclass

class bmcd_soft_model;
  int llr_scale;
  int esn0_threshold;
  int sat_threshold;
  bmcd_soft_slot slots[BMCD_SLOTS];
  int stat_records;
  int stat_causes[8];

  function new(int llr_scale = 1024, int esn0_threshold = 0, int sat_threshold = 256);
    this.llr_scale = llr_scale;
    this.esn0_threshold = esn0_threshold;
    this.sat_threshold = sat_threshold;
    reset();
  endfunction

  function void reset();
    foreach (slots[s]) begin
      slots[s] = new();
      slots[s].open = 0;
      slots[s].overflow = 0;
    end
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
    record.beats.push_back(word0);
    record.beats.push_back(word1);
    stat_records++;
    stat_causes[cause]++;
    return record;
  endfunction

  // One demodulator beat in, records out in the order they are queued
  function void put(bmcd_vv_beat beat, ref bmcd_soft_record out[$]);
    bmcd_soft_slot state;
    bmcd_soft_record record;
    int flags;
    int cause;
    bit [63:0] word;
    state = slots[beat.slot];
    case (beat.kind)
      BMCD_VV_ERASE: begin
        // Release an open burst that the erase beat names, only its header goes out
        if (state.open && bmcd_desc_fields::frame(state.desc) == bmcd_desc_fields::frame(beat.desc) &&
            bmcd_desc_fields::start(state.desc) == bmcd_desc_fields::start(beat.desc)) begin
          state.open = 0;
          state.llr.delete();
        end
        flags = bmcd_desc_fields::flags(beat.desc);
        cause = flags[BMCD_FLAG_PLAN_ERROR] ? BMCD_CAUSE_PLAN_ERROR :
            flags[BMCD_FLAG_RELOCK] ? BMCD_CAUSE_RELOCK : BMCD_CAUSE_PLAN_ERROR;
        out.push_back(header(beat.desc, cause, 0, 0, 0, 0));
      end
      BMCD_VV_OPEN: begin
        if (state.open) $fatal(1, "soft model: slot %0d opens twice", beat.slot);
        state.desc = beat.desc;
        state.open = 1;
        state.overflow = 0;
        state.llr.delete();
      end
      BMCD_VV_SYMBOL: begin
        if (!state.open) $fatal(1, "soft model: symbol on closed slot %0d", beat.slot);
        llrs(beat, state.llr);
      end
      default: begin
        if (!state.open) $fatal(1, "soft model: close on closed slot %0d", beat.slot);
        if (beat.marked > sat_threshold) cause = BMCD_CAUSE_SATURATION;
        else if (beat.esn0 < esn0_threshold) cause = BMCD_CAUSE_NO_SIGNAL;
        else if (state.overflow) cause = BMCD_CAUSE_OVERFLOW;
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
        out.push_back(record);
        state.open = 0;
      end
    endcase
  endfunction
endclass
