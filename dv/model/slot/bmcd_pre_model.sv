// Preamble demodulator reference model

// One started burst of a slot, from its pair 0 on
class bmcd_pre_burst_state;
  bit [BMCD_DESC_W-1:0] desc;
  int length;
  int points;
  int loop_shift;
  // Samples x[n] from pair 0 on, with the marks of each pair
  int sample_i[$];
  int sample_q[$];
  bit pair_saturated[$];
  bit pair_coef_error[$];
  // Timing and unique word
  bit timed;
  int fraction_code;
  int step;
  int early;
  int mu;
  bit found;
  int offset;
  int theta0;
  // Phase loop and decisions
  int next_symbol;
  int phase;
  int frequency;
  int previous_decision;
  int previous_x;
  int previous_y;
  longint sum_u;
  longint sum_v;
  int marked;
  bit coef_error;

  function int pairs();
    return pair_saturated.size();
  endfunction

  // Pairs of the span, 56 + len symbols and the late allowance of 4
  function bit span_taken();
    return pairs() >= 60 + length;
  endfunction

  // The unique-word search ends at pair 62
  function bit searching();
    return pairs() < 63;
  endfunction
endclass

class bmcd_pre_slot;
  bit pending;
  bit [BMCD_DESC_W-1:0] pending_desc;
  // Held on-time sample waiting for its partner
  bit held;
  int held_i;
  int held_q;
  bit [BMCD_TAG_W-1:0] held_tag;
  bit held_saturated;
  bit held_coef_error;
  // Queue entry of the held sample's pair
  bmcd_pre_entry held_entry;
  // Open bursts, oldest first
  bmcd_pre_burst_state bursts[$];
endclass

class bmcd_pre_model;
  static int UNIQUE_WORD[32] = '{
      0, 3, 1, 0, 0, 2, 0, 0, 0, 3, 1, 2, 3, 0, 3, 2,
      1, 2, 1, 3, 0, 3, 1, 3, 0, 1, 0, 0, 0, 1, 2, 3
  };
  static int WORD_I[4] = '{1, -1, -1, 1};
  static int WORD_Q[4] = '{1, 1, -1, -1};

  bmcd_pre_slot slots[BMCD_SLOTS];
  // Slot of each lane whose on-time sample waits for its partner, or -1
  int waiting_slot[2];
  // Lane schedules, or null when the beats need no times and no silence token is placed
  bmcd_pre_timing timing;
  // Input cycle of the beat or the entry cycle of the silence token now worked on
  longint input_first;
  // Input now taken, and the queue entry whose processing cycles make the beats
  bmcd_pre_input incoming;
  bmcd_pre_entry entry;
  bit at_once_now;
  int rebuild_cos[1024];
  int rebuild_sin[1024];
  int stat_bursts;
  int stat_erased;
  int stat_missed;

  function new();
    real pi;
    pi = 3.14159265358979323846;
    for (int i = 0; i < 1024; i++) begin
      rebuild_cos[i] = bmcd_vv_math::round_value(2047.0 * $cos(2.0 * pi * i / 1024.0));
      rebuild_sin[i] = bmcd_vv_math::round_value(2047.0 * $sin(2.0 * pi * i / 1024.0));
    end
    timing = null;
    reset();
  endfunction

  function void reset();
    foreach (slots[s]) begin
      slots[s] = new();
      slots[s].pending = 0;
      slots[s].held = 0;
      slots[s].held_entry = null;
    end
    waiting_slot = '{-1, -1};
    stat_bursts = 0;
    stat_erased = 0;
    stat_missed = 0;
    input_first = 0;
    incoming = null;
    entry = null;
    at_once_now = 0;
    if (timing != null) timing.reset();
  endfunction

  // Angle of the 24-bit CORDIC, zero for a zero vector
  static function int angle24(longint x, longint y);
    int angle;
    longint unused;
    if (x == 0 && y == 0) return 0;
    bmcd_vv_math::cordic(x, y, angle, unused);
    return angle;
  endfunction

  static function longint magnitude(longint x, longint y);
    longint a;
    longint b;
    a = (x < 0) ? -x : x;
    b = (y < 0) ? -y : y;
    return ((a + (b >> 1)) > (b + (a >> 1))) ? a + (b >> 1) : b + (a >> 1);
  endfunction

  static function int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function void send_erase(int slot, bit [BMCD_DESC_W-1:0] desc, ref bmcd_vv_beat out[$]);
    bmcd_vv_beat erase;
    erase = new();
    erase.kind = BMCD_VV_ERASE;
    erase.slot = slot;
    erase.desc = desc;
    erase.made = input_first;
    if (at_once_now && incoming != null) begin
      erase.timing = new();
      incoming.at_once = erase.timing;
    end else if (entry != null) erase.timing = entry.make();
    out.push_back(erase);
    stat_erased++;
  endfunction

  function void erase_relock(int slot, bit [BMCD_DESC_W-1:0] desc, ref bmcd_vv_beat out[$]);
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    send_erase(slot, desc, out);
  endfunction

  // Last tick of a burst's span, 59 + len symbols after its start
  static function longint span_tick(bit [BMCD_DESC_W-1:0] desc);
    return longint'(bmcd_desc_fields::start(desc)) +
        longint'(bmcd_desc_fields::length(desc) + 59) * (2 << bmcd_desc_fields::rate(desc));
  endfunction

  // Abort marker: the pending burst, else the newest open burst
  function void abort(int slot, bit [BMCD_DESC_W-1:0] desc, ref bmcd_vv_beat out[$]);
    bmcd_pre_slot state;
    state = slots[slot];
    if (state.pending && bmcd_vv_model::same_burst(state.pending_desc, desc)) begin
      state.pending = 0;
      send_erase(slot, desc, out);
      return;
    end
    if (state.bursts.size() > 0 && bmcd_vv_model::same_burst(state.bursts[$].desc, desc)) begin
      void'(state.bursts.pop_back());
      send_erase(slot, desc, out);
    end
  endfunction

  // One post beat in. Without lane schedules it is worked on at once, and otherwise it waits in
  // its lane until run reaches its leave cycle.
  function void put(bmcd_post_beat beat, ref bmcd_vv_beat out[$]);
    bmcd_pre_input waiting;
    incoming = null;
    entry = null;
    if (timing == null) begin
      take(beat, out);
      return;
    end
    waiting = new(beat.slot, PRE_INPUT_PLAIN);
    waiting.cycle = beat.leave;
    waiting.beat = beat;
    timing.add_input(waiting);
  endfunction

  // Work on the inputs and silence tokens of both lanes in cycle order up to a cycle before
  // which every input is known, and place the beats whose cycles come before it
  function void run(longint limit, ref bmcd_vv_beat out[$]);
    bmcd_pre_lane_clock lane;
    longint next;
    longint cycle;
    int slot;
    if (timing == null) return;
    foreach (timing.lanes[l]) begin
      lane = timing.lanes[l];
      forever begin
        next = lane.next_cycle();
        lane.place_markers(((next < limit) ? next : limit) - 1);
        cycle = lane.token_entry(((next < limit - 1) ? next : limit - 1), slot);
        if (cycle >= 0) begin
          lane.enter_token(cycle, silence(32 * l + slot, cycle, out));
          continue;
        end
        if (next >= limit) break;
        incoming = lane.inputs.pop_front();
        entry = null;
        input_first = incoming.cycle;
        take(incoming.beat, out);
        lane.take(incoming);
        incoming = null;
        entry = null;
      end
      lane.place_markers(limit - 1);
      lane.run_output(limit - 1);
    end
    if (limit > timing.reached) timing.reached = limit;
  endfunction

  function void take(bmcd_post_beat beat, ref bmcd_vv_beat out[$]);
    bmcd_pre_slot state;
    int lane;
    int flags;
    int kind;
    lane = beat.slot / 32;
    state = slots[beat.slot];
    if (beat.marker) begin
      flags = bmcd_desc_fields::flags(beat.desc);
      kind = bmcd_desc_fields::kind(beat.desc);

      // Sort the marker, erasures leave at once
      at_once_now = 1;
      if (flags[BMCD_FLAG_PLAN_ERROR]) begin
        send_erase(beat.slot, beat.desc, out);
        at_once_now = 0;
        return;
      end
      if (kind != BMCD_TYPE_DATA) begin
        at_once_now = 0;
        return;
      end
      if (flags[BMCD_FLAG_ERASE]) begin
        send_erase(beat.slot, beat.desc, out);
        at_once_now = 0;
        return;
      end
      at_once_now = 0;

      // End the lane's wait so the marker comes after the pair
      end_wait(lane, out);
      if (incoming != null) begin
        incoming.kind = PRE_INPUT_MARKER;
        incoming.entry = new(beat.slot);
      end
      entry = (incoming != null) ? incoming.entry : null;
      if (flags[BMCD_FLAG_RELOCK]) begin
        abort(beat.slot, beat.desc, out);
        return;
      end
      if (state.pending) give_up(beat.slot, out);
      state.pending_desc = beat.desc;
      state.pending = 1;
      return;
    end

    // Pair an on-time sample with the next off-time sample of its slot, or with zero when an
    // on-time sample or an opening or abort marker of the lane comes first
    if (beat.on_time) begin
      end_wait(lane, out);
      waiting_slot[lane] = beat.slot;
      if (incoming != null) begin
        incoming.kind = PRE_INPUT_ON_TIME;
        incoming.entry = new(beat.slot);
      end
      state.held_entry = (incoming != null) ? incoming.entry : null;
      state.held = 1;
      state.held_i = bmcd_sext(beat.data_i, 16);
      state.held_q = bmcd_sext(beat.data_q, 16);
      state.held_tag = beat.tag;
      state.held_saturated = beat.saturated;
      state.held_coef_error = beat.coef_error;
      return;
    end
    if (incoming != null) incoming.kind = PRE_INPUT_OFF_TIME;
    if (waiting_slot[lane] != beat.slot) return;
    waiting_slot[lane] = -1;
    take_pair(beat.slot, bmcd_sext(beat.data_i, 16), bmcd_sext(beat.data_q, 16), out);
  endfunction

  function void end_wait(int lane, ref bmcd_vv_beat out[$]);
    if (waiting_slot[lane] < 0) return;
    take_pair(waiting_slot[lane], 0, 0, out);
    waiting_slot[lane] = -1;
  endfunction

  function void unit_pulse(longint cycle);
    if (timing != null) timing.pulse(cycle);
  endfunction

  // Silence token entering its lane in a cycle. It ends every open burst, oldest first, with one
  // processing cycle more for each, and then gives up the pending burst.
  function bmcd_pre_entry silence(int slot, longint cycle, ref bmcd_vv_beat out[$]);
    bmcd_pre_entry token;
    token = new(slot, 1);
    entry = token;
    incoming = null;
    input_first = cycle;
    foreach (slots[slot].bursts[b]) begin
      erase_relock(slot, slots[slot].bursts[b].desc, out);
      token.again();
    end
    slots[slot].bursts.delete();
    if (slots[slot].pending) give_up(slot, out);
    entry = null;
    return token;
  endfunction

  function void give_up(int slot, ref bmcd_vv_beat out[$]);
    slots[slot].pending = 0;
    stat_missed++;
    erase_relock(slot, slots[slot].pending_desc, out);
  endfunction

  // A complete pair: cuts, give-up, start, then every open burst takes it
  function void take_pair(int slot, int late_i, int late_q, ref bmcd_vv_beat out[$]);
    bmcd_pre_slot state;
    bmcd_pre_burst_state burst;
    bmcd_pre_burst_state kept[$];
    bit starting;
    bmcd_pre_entry outer;
    state = slots[slot];
    state.held = 0;
    outer = entry;
    entry = state.held_entry;
    state.held_entry = null;
    starting = state.pending && bmcd_vv_model::tag_at(state.held_tag, state.pending_desc);

    // Cut bursts short of their span, and a search the pending burst would displace
    foreach (state.bursts[b]) begin
      burst = state.bursts[b];
      if ((!burst.span_taken() && (starting || bmcd_vv_model::tag_after_tick(
              state.held_tag, bmcd_desc_fields::frame(burst.desc), span_tick(burst.desc)))) ||
          (starting && burst.searching())) begin
        erase_relock(slot, burst.desc, out);
        if (entry != null) entry.again();
      end else kept.push_back(burst);
    end
    state.bursts = kept;

    // Give up a pending burst whose start has passed
    if (state.pending && bmcd_vv_model::tag_after(state.held_tag, state.pending_desc)) begin
      give_up(slot, out);
      if (entry != null) entry.again();
    end

    // Start the pending burst on its own tag
    if (starting) begin
      burst = new();
      burst.desc = state.pending_desc;
      burst.length = bmcd_desc_fields::length(burst.desc);
      burst.points = (bmcd_desc_fields::modulation(burst.desc) == BMCD_MOD_8PSK) ? 8 : 4;
      burst.loop_shift = (burst.points == 8) ? 9 : 10;
      burst.timed = 0;
      burst.found = 0;
      burst.next_symbol = 0;
      burst.marked = 0;
      burst.coef_error = 0;
      burst.sum_u = 0;
      burst.sum_v = 0;
      state.bursts.push_back(burst);
      state.pending = 0;
      stat_bursts++;
    end

    // Every open burst takes the pair
    kept.delete();
    foreach (state.bursts[b]) begin
      burst = state.bursts[b];
      burst.sample_i.push_back(state.held_i);
      burst.sample_q.push_back(state.held_q);
      burst.sample_i.push_back(late_i);
      burst.sample_q.push_back(late_q);
      burst.pair_saturated.push_back(state.held_saturated);
      burst.pair_coef_error.push_back(state.held_coef_error);
      if (!advance(slot, burst, out)) kept.push_back(burst);
    end
    state.bursts = kept;
    entry = outer;
  endfunction

  // Timing after pair 15, unique word after pair 60, symbol k at pair k + 11; 1 when closed
  function bit advance(int slot, bmcd_pre_burst_state burst, ref bmcd_vv_beat out[$]);
    int newest;
    newest = burst.pairs() - 1;
    if (newest == 15) measure_timing(burst);
    if (newest == 60) search_word(burst);
    if (!burst.found) return 0;
    while (burst.next_symbol < burst.length && 56 + burst.offset + burst.next_symbol + 11 <= newest)
    begin
      emit_symbol(slot, burst, out);
      burst.next_symbol++;
    end
    return burst.next_symbol == burst.length;
  endfunction

  // Tone sums over samples 12 to 31, common scaling, then the fraction
  function void measure_timing(bmcd_pre_burst_state burst);
    longint p_i;
    longint p_q;
    longint q_i;
    longint q_q;
    longint x_i;
    longint x_q;
    longint largest;
    longint r_i[2];
    longint r_q[2];
    longint w_i;
    longint w_q;
    int shift;
    int z;
    p_i = 0;
    p_q = 0;
    q_i = 0;
    q_q = 0;
    for (int n = 12; n <= 31; n++) begin
      x_i = burst.sample_i[n];
      x_q = burst.sample_q[n];
      case (n % 4)
        0: begin
          p_i += x_i;
          p_q += x_q;
          q_i += x_i;
          q_q += x_q;
        end
        1: begin
          p_i += x_q;
          p_q -= x_i;
          q_i -= x_q;
          q_q += x_i;
        end
        2: begin
          p_i -= x_i;
          p_q -= x_q;
          q_i -= x_i;
          q_q -= x_q;
        end
        default: begin
          p_i -= x_q;
          p_q += x_i;
          q_i += x_q;
          q_q -= x_i;
        end
      endcase
    end

    // Least n with every part in [-2^n, 2^n)
    shift = 0;
    while (shift < 21 && !(fits(p_i, shift) && fits(p_q, shift) && fits(q_i, shift) &&
                           fits(q_q, shift)))
      shift++;
    r_i[0] = (p_i <<< (21 - shift)) >>> 6;
    r_q[0] = (p_q <<< (21 - shift)) >>> 6;
    r_i[1] = (q_i <<< (21 - shift)) >>> 6;
    r_q[1] = (q_q <<< (21 - shift)) >>> 6;
    w_i = r_i[0] * r_i[1] + r_q[0] * r_q[1];
    w_q = r_q[0] * r_i[1] - r_i[0] * r_q[1];
    z = angle24(w_i >>> 9, w_q >>> 9);
    burst.fraction_code = ((-((z + 64) >> 7)) % 512 + 512) % 512;
    burst.timed = 1;

    // Nearest sample for the correlator, and the interpolator base
    if (burst.fraction_code >= 128 && burst.fraction_code < 256) burst.step = 1;
    else if (burst.fraction_code >= 256 && burst.fraction_code < 384) burst.step = -1;
    else burst.step = 0;
    burst.early = (burst.fraction_code >= 256) ? -1 : 0;
    burst.mu = burst.fraction_code % 256;
  endfunction

  static function bit fits(longint value, int shift);
    return value >= -(longint'(1) << shift) && value < (longint'(1) << shift);
  endfunction

  // Correlate the unique word at every whole offset, keep the largest
  function void search_word(bmcd_pre_burst_state burst);
    longint c_i;
    longint c_q;
    longint best_i;
    longint best_q;
    longint best;
    longint size;
    longint y_i;
    longint y_q;
    int index;
    int u;
    best = -1;
    best_i = 0;
    best_q = 0;
    for (int d = -4; d <= 4; d++) begin
      c_i = 0;
      c_q = 0;
      for (int i = 0; i < 32; i++) begin
        index = 2 * (24 + d + i) + burst.step;
        y_i = burst.sample_i[index];
        y_q = burst.sample_q[index];
        u = UNIQUE_WORD[i];
        // Multiply by the conjugate of the word point
        c_i += y_i * WORD_I[u] + y_q * WORD_Q[u];
        c_q += y_q * WORD_I[u] - y_i * WORD_Q[u];
      end
      size = magnitude(c_i, c_q);
      if (size > best) begin
        best = size;
        best_i = c_i;
        best_q = c_q;
        burst.offset = d;
      end
    end
    burst.theta0 = angle24(best_i, best_q);
    burst.found = 1;
    burst.phase = burst.theta0 * 64;
    burst.frequency = 0;
  endfunction

  // Farrow interpolation of one part
  function int interpolate(int base, int mu, ref int part[$]);
    longint x_before;
    longint x_0;
    longint x_1;
    longint x_2;
    longint d3;
    longint d2;
    longint d1;
    longint h3;
    longint h2;
    longint h1;
    x_before = part[base-1];
    x_0 = part[base];
    x_1 = part[base+1];
    x_2 = part[base+2];
    d3 = -x_before + 3 * x_0 - 3 * x_1 + x_2;
    d2 = 3 * x_before - 6 * x_0 + 3 * x_1;
    d1 = -2 * x_before - 3 * x_0 + 6 * x_1 - x_2;
    h3 = (d3 * mu) >>> 8;
    h2 = ((h3 + d2) * mu) >>> 8;
    h1 = ((h2 + d1) * mu) >>> 8;
    return sat16(x_0 + ((5461 * h1 + 16384) >>> 15));
  endfunction

  // Interpolate, track and decide one data symbol, with its beats
  function void emit_symbol(int slot, bmcd_pre_burst_state burst, ref bmcd_vv_beat out[$]);
    int k;
    int base;
    int z_i;
    int z_q;
    int z;
    longint size;
    int angle;
    int level;
    int m;
    int derotated;
    int decision;
    int error;
    int q;
    int x;
    int y;
    int quarter;
    int difference;
    longint rx;
    longint ry;
    longint u;
    longint v;
    bmcd_vv_beat beat;
    bmcd_vv_item timing_item;
    m = burst.points;
    k = 56 + burst.offset + burst.next_symbol;
    base = 2 * k + burst.early;
    z_i = interpolate(base, burst.mu, burst.sample_i);
    z_q = interpolate(base, burst.mu, burst.sample_q);

    // Polar form as in build S
    bmcd_vv_math::cordic(z_i, z_q, z, size);
    angle = ((z + 8) >> 4) % 4096;
    level = int'(size >> 2);

    // Decision-directed loop
    derotated = ((angle - (burst.phase >> 10)) % 4096 + 4096) % 4096;
    decision = ((derotated * m + 2048) >> 12) % m;
    error = derotated % (1 << burst.loop_shift);
    if (error >= (1 << (burst.loop_shift - 1))) error -= 1 << burst.loop_shift;
    burst.frequency += 4 * error;
    if (burst.frequency > 32767) burst.frequency = 32767;
    if (burst.frequency < -32768) burst.frequency = -32768;
    burst.phase = ((burst.phase + 128 * error + burst.frequency) % (1 << 22) + (1 << 22)) % (1 << 22);

    // Derotated symbol
    q = ((derotated + 2) >> 2) % 1024;
    x = int'((longint'(level) * rebuild_cos[q] + 1024) >>> 11);
    y = int'((longint'(level) * rebuild_sin[q] + 1024) >>> 11);

    // Es/N0 sums on the symbol turned onto its decision
    quarter = (m == 8) ? decision >> 1 : decision;
    case (quarter)
      0: begin
        rx = x;
        ry = y;
      end
      1: begin
        rx = y;
        ry = -x;
      end
      2: begin
        rx = -x;
        ry = -y;
      end
      default: begin
        rx = -y;
        ry = x;
      end
    endcase
    if (m == 8 && decision % 2 == 1) begin
      u = (181 * (rx + ry)) >>> 8;
      v = (181 * (ry - rx)) >>> 8;
    end else begin
      u = rx;
      v = ry;
    end
    burst.sum_u += u;
    burst.sum_v += v * v;
    burst.marked += burst.pair_saturated[k];
    burst.coef_error |= burst.pair_coef_error[k];

    // Open at the reference, a symbol beat for every later one
    beat = new();
    beat.made = input_first;
    if (entry != null) beat.timing = entry.make();
    beat.slot = slot;
    beat.modulation = bmcd_desc_fields::modulation(burst.desc);
    if (burst.next_symbol == 0) begin
      beat.kind = BMCD_VV_OPEN;
      beat.desc = burst.desc;
    end else begin
      difference = ((decision - burst.previous_decision) % m + m) % m;
      beat.kind = BMCD_VV_SYMBOL;
      beat.current_x = x;
      beat.current_y = y;
      beat.previous_x = burst.previous_x;
      beat.previous_y = burst.previous_y;
      beat.decision = difference ^ (difference >> 1);
      beat.last = (burst.next_symbol == burst.length - 1);
    end
    out.push_back(beat);
    burst.previous_decision = decision;
    burst.previous_x = x;
    burst.previous_y = y;

    // Close after the last symbol
    if (burst.next_symbol == burst.length - 1) begin
      if (beat.timing != null) beat.timing.closes = 1;
      timing_item = beat.timing;
      beat = new();
      beat.kind = BMCD_VV_CLOSE;
      beat.made = input_first;
      beat.timing = timing_item;
      beat.after = 1;
      beat.slot = slot;
      beat.modulation = bmcd_desc_fields::modulation(burst.desc);
      beat.esn0 = bmcd_vv_model::esn0_code(burst.sum_u, burst.sum_v, burst.length);
      beat.marked = burst.marked;
      beat.coef_error = burst.coef_error;
      out.push_back(beat);
    end
  endfunction
endclass
