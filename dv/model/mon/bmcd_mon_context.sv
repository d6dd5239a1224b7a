// One monitor context

class bmcd_mon_context;
  static bit [31:0] UNIQUE_WORD = 32'h2D766F08;
  static int REACH = 10;
  static int CANDIDATES = 2 * REACH + 1;
  static int WINDOW = 8;

  // Burst descriptor
  int kind;
  int rate;
  int length;
  int terminal;
  int slot;
  int time_slot;
  int frame;
  int start;
  // Lengths of the burst's own frame and of the frame before it
  int frame_ticks;
  int previous_ticks;

  // Measured region
  int first_symbol;
  int symbols;
  int first_half;
  int close_position;

  // Tone sums by half, [half][rail], rail 0 is I
  longint even_sum[2][2];
  longint odd_sum[2][2];
  longint word_sum[21][2];
  int samples;

  function new(bit [BMCD_DESC_W-1:0] desc, int frame_ticks, int previous_ticks);
    kind = int'(desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W]);
    rate = int'(desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W]);
    length = int'(desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W]);
    terminal = int'(desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W]);
    slot = int'(desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]);
    time_slot = int'(desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]);
    frame = int'(desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W]);
    start = int'(desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]);
    this.frame_ticks = frame_ticks;
    this.previous_ticks = previous_ticks;
    if (kind == BMCD_TYPE_ACQ) begin
      first_symbol = 8;
      symbols = length - 48;
      close_position = 2 * length + 14;
    end else begin
      first_symbol = 0;
      symbols = length;
      close_position = 2 * length - 1;
    end
    first_half = symbols >>> 1;
    foreach (even_sum[h, r]) begin
      even_sum[h][r] = 0;
      odd_sum[h][r]  = 0;
    end
    foreach (word_sum[c, r]) word_sum[c][r] = 0;
    samples = 0;
  endfunction

  // Half-symbol position of a tag, or 0 in found when its frame is not adjacent
  function int position(bit [BMCD_TAG_W-1:0] tag, output bit found);
    int sample_frame;
    int tick;
    int frame_step;
    sample_frame = int'(tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]);
    tick = int'(tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]);
    found = 1'b1;
    if (sample_frame == frame) frame_step = 0;
    else if (sample_frame == (frame + 255) % 256) frame_step = -1;
    else if (sample_frame == (frame + 1) % 256) frame_step = 1;
    else begin
      found = 1'b0;
      return 0;
    end
    if (frame_step < 0) return (tick - start - previous_ticks) >>> rate;
    return (tick - start + frame_step * frame_ticks) >>> rate;
  endfunction

  // Take one sample of the slot, returns 1 when the context closes
  function bit take(bit [BMCD_TAG_W-1:0] tag, bit on_time, int sample_i, int sample_q);
    bit found;
    int n;
    int half;
    int sign;
    int j;
    n = position(tag, found);
    if (!found) return 1'b0;

    // Tone sums
    if (symbols > 0 && n >= 2 * first_symbol && n < 2 * (first_symbol + symbols)) begin
      half = (n < 2 * (first_symbol + first_half)) ? 0 : 1;
      sign = (n % 4 < 2) ? 1 : -1;
      if (n % 2 == 0) begin
        even_sum[half][0] = bmcd_mon_math::wrap(even_sum[half][0] + sign * sample_i, 24);
        even_sum[half][1] = bmcd_mon_math::wrap(even_sum[half][1] + sign * sample_q, 24);
      end else begin
        odd_sum[half][0] = bmcd_mon_math::wrap(odd_sum[half][0] + sign * sample_i, 24);
        odd_sum[half][1] = bmcd_mon_math::wrap(odd_sum[half][1] + sign * sample_q, 24);
      end
      samples++;
    end

    // Unique-word candidates
    if (kind == BMCD_TYPE_ACQ && on_time && n >= 0) begin
      j = (n >>> 1) - (length - 32 - REACH);
      if (j >= 0 && j <= 31 + 2 * REACH) begin
        for (int c = 0; c < CANDIDATES; c++) begin
          if (j - c >= 0 && j - c <= 31) begin
            sign = UNIQUE_WORD[j-c] ? -1 : 1;
            word_sum[c][0] = bmcd_mon_math::wrap(word_sum[c][0] + sign * sample_i, 22);
            word_sum[c][1] = bmcd_mon_math::wrap(word_sum[c][1] + sign * sample_q, 22);
          end
        end
      end
    end
    return n >= close_position;
  endfunction

  // Tone sums P = (E_I + O_Q) + j (E_Q - O_I), Q = (E_I - O_Q) + j (E_Q + O_I)
  function void tones(longint e_i, longint e_q, longint o_i, longint o_q, output int angle_p,
                      output longint magnitude_p, output int angle_q, output longint magnitude_q);
    bmcd_mon_math::cordic(e_i + o_q, e_q - o_i, angle_p, magnitude_p);
    bmcd_mon_math::cordic(e_i - o_q, e_q + o_i, angle_q, magnitude_q);
  endfunction

  function bmcd_mon_meas result(int signal_level, int uw_threshold);
    bmcd_mon_meas meas;
    int angle_p1, angle_q1, angle_p2, angle_q2, angle_p, angle_q;
    longint magnitude_p1, magnitude_q1, magnitude_p2, magnitude_q2, magnitude_p, magnitude_q;
    int difference;
    int word_angle;
    longint word_magnitude[21];
    longint peak;
    longint neighbour_before;
    longint neighbour_after;
    longint pair;
    longint level_first;
    longint level_second;
    int best;
    int whole;
    int offset;
    meas = new();
    meas.kind = kind;
    meas.terminal = terminal;
    meas.frame = frame;
    meas.slot = slot;
    meas.time_slot = time_slot;

    // Short acquisition bursts are flagged without a measurement
    if (kind == BMCD_TYPE_ACQ && length < 64) begin
      meas.outside = 1'b1;
      return meas;
    end

    // Halves and whole burst
    tones(even_sum[0][0], even_sum[0][1], odd_sum[0][0], odd_sum[0][1], angle_p1, magnitude_p1,
          angle_q1, magnitude_q1);
    tones(even_sum[1][0], even_sum[1][1], odd_sum[1][0], odd_sum[1][1], angle_p2, magnitude_p2,
          angle_q2, magnitude_q2);
    tones(even_sum[0][0] + even_sum[1][0], even_sum[0][1] + even_sum[1][1],
          odd_sum[0][0] + odd_sum[1][0], odd_sum[0][1] + odd_sum[1][1], angle_p, magnitude_p,
          angle_q, magnitude_q);
    meas.level = magnitude_p + magnitude_q;
    // An acquisition burst without signal in either half is flagged as well
    if (meas.level < longint'(symbols) * signal_level ||
        kind == BMCD_TYPE_ACQ && (magnitude_p1 + magnitude_q1 < longint'(first_half) * signal_level ||
        magnitude_p2 + magnitude_q2 < longint'(symbols - first_half) * signal_level)) begin
      meas.cause = BMCD_CAUSE_NO_SIGNAL;
      meas.outside = (kind == BMCD_TYPE_ACQ);
      return meas;
    end
    meas.fraction = bmcd_mon_math::wrap16(angle_q - angle_p);
    difference = bmcd_mon_math::wrap16((angle_p2 + angle_q2) - (angle_p1 + angle_q1));
    if (symbols >= 16)
      meas.frequency = bmcd_mon_math::sat16(
          (longint'(difference) * bmcd_mon_math::reciprocal(symbols) + 2048) >>> 12
      );
    if (kind != BMCD_TYPE_ACQ) return meas;

    // Peak over the whole-symbol candidates
    best = 0;
    for (int c = 0; c < CANDIDATES; c++) begin
      bmcd_mon_math::cordic(word_sum[c][0], word_sum[c][1], word_angle, word_magnitude[c]);
      if (word_magnitude[c] > word_magnitude[best]) best = c;
    end
    peak = word_magnitude[best];

    // Neighbours beyond the ends count as zero
    neighbour_before = (best == 0) ? 0 : word_magnitude[best-1];
    neighbour_after = (best == CANDIDATES - 1) ? 0 : word_magnitude[best+1];
    meas.peak = best;

    // Whole symbol decided with the fraction
    whole = best - REACH;
    if (meas.fraction < -24576 && neighbour_after > neighbour_before) offset = whole + 1;
    else if (meas.fraction > 24576 && neighbour_after <= neighbour_before) offset = whole - 1;
    else offset = whole;

    // Peak pair against the level per symbol of each half
    pair = (neighbour_after > neighbour_before) ? peak + neighbour_after : peak + neighbour_before;
    level_first = magnitude_p1 + magnitude_q1;
    level_second = magnitude_p2 + magnitude_q2;
    meas.pair = pair;
    meas.level_first = level_first;
    meas.level_second = level_second;
    if (pair * first_half < 2 * longint'(uw_threshold) * level_first ||
        pair * (symbols - first_half) < 2 * longint'(uw_threshold) * level_second ||
        offset > WINDOW || offset < -WINDOW || offset == WINDOW && meas.fraction > 16384 ||
        offset == -WINDOW && meas.fraction < -16384) begin
      meas.outside   = 1'b1;
      meas.fraction  = 0;
      meas.frequency = 0;
      return meas;
    end
    meas.offset = offset;
    return meas;
  endfunction
endclass
