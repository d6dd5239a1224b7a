// Burst demodulator reference model

typedef enum int {
  BMCD_VV_SYMBOL = 0,
  BMCD_VV_OPEN   = 1,
  BMCD_VV_CLOSE  = 2,
  BMCD_VV_ERASE  = 3
} bmcd_vv_kind_e;

// One beat of the demodulator to soft stream
class bmcd_vv_beat;
  bmcd_vv_kind_e kind;
  int slot;
  int modulation;
  int current_x;
  int current_y;
  int previous_x;
  int previous_y;
  int decision;
  bit last;
  bit [BMCD_DESC_W-1:0] desc;
  int esn0;
  int marked;
  bit coef_error;
  // Cycles between which the beat can leave, for the buffer space test of soft
  longint time_first;
  longint time_last;
  // Decision or erase that gives the leave cycles, one cycle later for a close, and a cycle
  // before which it cannot leave
  bmcd_vv_item timing;
  int after;
  longint made;

  function new();
    kind = BMCD_VV_SYMBOL;
    time_first = 0;
    time_last = 0;
    timing = null;
    after = 0;
    made = 0;
    slot = 0;
    modulation = 0;
    current_x = 0;
    current_y = 0;
    previous_x = 0;
    previous_y = 0;
    decision = 0;
    last = 0;
    desc = '0;
    esn0 = 0;
    marked = 0;
    coef_error = 0;
  endfunction

  function bit same(bmcd_vv_beat other);
    return kind == other.kind && slot == other.slot && modulation == other.modulation &&
        current_x == other.current_x && current_y == other.current_y &&
        previous_x == other.previous_x && previous_y == other.previous_y &&
        decision == other.decision && last == other.last && desc == other.desc &&
        esn0 == other.esn0 && marked == other.marked && coef_error == other.coef_error;
  endfunction

  function string describe();
    case (kind)
      BMCD_VV_OPEN: return $sformatf("open slot %0d mod %0d desc %h", slot, modulation, desc);
      BMCD_VV_CLOSE:
      return $sformatf(
          "close slot %0d esn0 %0d marked %0d coef %0d", slot, esn0, marked, coef_error
      );
      BMCD_VV_ERASE: return $sformatf("erase slot %0d desc %h", slot, desc);
      default:
      return $sformatf(
          "symbol slot %0d (%0d, %0d) prev (%0d, %0d) g %0d last %0d",
          slot,
          current_x,
          current_y,
          previous_x,
          previous_y,
          decision,
          last
      );
    endcase
  endfunction
endclass

// Vectoring CORDIC and the tables of the demodulator
class bmcd_vv_math;
  static int atan_table[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
  static
  int
  log_table[32] = '{
      0,
      1,
      3,
      4,
      5,
      7,
      8,
      9,
      10,
      11,
      13,
      14,
      15,
      16,
      17,
      18,
      19,
      20,
      21,
      22,
      22,
      23,
      24,
      25,
      26,
      27,
      27,
      28,
      29,
      30,
      31,
      31
  };

  // Angle in 2^-16 turn and magnitude with the CORDIC gain
  static function void cordic(longint x0, longint y0, output int angle, output longint magnitude);
    longint x;
    longint y;
    longint x_next;
    longint y_next;
    int z;
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = 32768;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = (z + atan_table[i]) % 65536;
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = (z - atan_table[i] + 65536) % 65536;
      end
      x = x_next;
      y = y_next;
    end
    angle = z;
    magnitude = x;
  endfunction

  static function int round_value(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Logarithm in 1/32 octave
  static function longint lg(longint value);
    int position;
    int fraction;
    position = 0;
    while ((value >> (position + 1)) != 0) position++;
    if (position >= 5) fraction = int'((value >> (position - 5)) % 32);
    else fraction = int'((value << (5 - position)) % 32);
    return 32 * position + log_table[fraction];
  endfunction
endclass

// A data burst being gathered in one slot
class bmcd_vv_burst;
  bit [BMCD_DESC_W-1:0] desc;
  int length;
  int points;
  int angle[$];
  int magnitude[$];
  int marked;
  bit coef_error;
  // Slot symbol count at which the last decision is due, and of the burst's first symbol
  longint due;
  longint first_symbol;
  // Decisions made so far, one per symbol from the first
  bmcd_vv_item items[$];
endclass

class bmcd_vv_slot;
  bit [BMCD_DESC_W-1:0] pending_desc;
  bit pending;
  // Burst still taking symbols, and gathered bursts waiting out the lag
  bmcd_vv_burst burst;
  bmcd_vv_burst waiting[$];
  longint symbols;
endclass

class bmcd_vv_model;
  int half_window;
  // Lane schedules, or null when the beats need no times and no silence token is placed
  bmcd_vv_timing timing;
  // Input cycle of the beat or the entry cycle of the silence token now worked on
  longint input_first;
  // Input and token of the beat or silence now worked on
  bmcd_vv_input incoming;
  bmcd_vv_token token;
  bit marker_token;
  bmcd_vv_slot slots[BMCD_SLOTS];
  int unit_cos[256];
  int unit_sin[256];
  int rebuild_cos[1024];
  int rebuild_sin[1024];
  int stat_bursts;
  int stat_erased;
  int stat_missed;

  function new(int half_window = 16);
    real pi;
    pi = 3.14159265358979323846;
    this.half_window = (half_window > 16) ? 16 : half_window;
    timing = null;
    for (int i = 0; i < 256; i++) begin
      unit_cos[i] = bmcd_vv_math::round_value(1023.0 * $cos(2.0 * pi * i / 256.0));
      unit_sin[i] = bmcd_vv_math::round_value(1023.0 * $sin(2.0 * pi * i / 256.0));
    end
    for (int i = 0; i < 1024; i++) begin
      rebuild_cos[i] = bmcd_vv_math::round_value(2047.0 * $cos(2.0 * pi * i / 1024.0));
      rebuild_sin[i] = bmcd_vv_math::round_value(2047.0 * $sin(2.0 * pi * i / 1024.0));
    end
    reset();
  endfunction

  function void reset();
    foreach (slots[s]) begin
      slots[s] = new();
      slots[s].pending = 0;
      slots[s].burst = null;
      slots[s].waiting.delete();
      slots[s].symbols = 0;
    end
    stat_bursts = 0;
    stat_erased = 0;
    stat_missed = 0;
    input_first = 0;
    incoming = null;
    token = null;
    marker_token = 0;
    if (timing != null) timing.reset();
  endfunction

  // Work cycle of the token now worked on, with the beat it makes if any
  function bmcd_vv_item work_cycle(bit makes);
    bmcd_vv_item item;
    item = null;
    if (token == null) return null;
    if (makes) begin
      item = new();
      token.add(item, marker_token ? 0 : token.work);
    end
    if (!marker_token) token.work++;
    return item;
  endfunction

  // Step of the slot's newest symbol, which decides symbol j - L of a burst still open
  function void step(bmcd_vv_slot state);
    longint k;
    bmcd_vv_burst owner;
    bmcd_vv_item item;
    if (token == null) return;
    k = state.symbols - half_window;
    owner = null;
    if (state.burst != null && k >= state.burst.first_symbol) owner = state.burst;
    foreach (state.waiting[i])
      if (k >= state.waiting[i].first_symbol &&
          k < state.waiting[i].first_symbol + state.waiting[i].length)
        owner = state.waiting[i];
    item = work_cycle(owner != null);
    if (owner == null) return;
    item.closes = k == owner.first_symbol + owner.length - 1;
    owner.items.push_back(item);
  endfunction

  // Earliest leave cycle of a decision already placed for a burst whose beats are not yet made,
  // because the model makes them only once the burst has its last symbol
  function longint open_floor(longint limit);
    longint earliest;
    earliest = limit;
    foreach (slots[s]) begin
      if (slots[s].burst != null) earliest = item_floor(slots[s].burst, earliest);
      foreach (slots[s].waiting[i]) earliest = item_floor(slots[s].waiting[i], earliest);
    end
    return earliest;
  endfunction

  static function longint item_floor(bmcd_vv_burst burst, longint earliest);
    if (burst.items.size() == 0 || burst.items[0].sent == 0) return earliest;
    return (burst.items[0].time_first < earliest) ? burst.items[0].time_first : earliest;
  endfunction

  // Times of one decision beat of a burst
  function void place(bmcd_vv_burst burst, int k, bmcd_vv_beat beat);
    beat.made = input_first;
    if (timing == null || burst.items.size() != burst.length) return;
    beat.timing = burst.items[k];
  endfunction

  static function bit same_burst(bit [BMCD_DESC_W-1:0] a, bit [BMCD_DESC_W-1:0] b);
    return bmcd_desc_fields::frame(a) == bmcd_desc_fields::frame(b) &&
        bmcd_desc_fields::start(a) == bmcd_desc_fields::start(b);
  endfunction

  // Erase beat in the slot's sequence, or made at once from the marker now put
  function void send_erase(int slot, bit [BMCD_DESC_W-1:0] desc, ref bmcd_vv_beat out[$],
                           input bit at_once = 0);
    bmcd_vv_beat erase;
    erase = new();
    erase.kind = BMCD_VV_ERASE;
    erase.slot = slot;
    erase.desc = desc;
    erase.made = input_first;
    if (timing != null && at_once && incoming != null) begin
      erase.timing = new();
      incoming.at_once = erase.timing;
    end else if (timing != null) erase.timing = work_cycle(1);
    out.push_back(erase);
    stat_erased++;
  endfunction

  // Abort marker of a re-lock flush, drops the pending burst or the newest open one
  function void abort(int slot, bit [BMCD_DESC_W-1:0] desc, ref bmcd_vv_beat out[$]);
    bmcd_vv_slot state;
    state = slots[slot];
    if (state.pending && same_burst(state.pending_desc, desc)) begin
      state.pending = 0;
      send_erase(slot, desc, out);
      return;
    end
    if (state.burst != null) begin
      if (same_burst(state.burst.desc, desc)) begin
        state.burst = null;
        send_erase(slot, desc, out);
      end
      return;
    end
    if (state.waiting.size() > 0 && same_burst(state.waiting[$].desc, desc)) begin
      void'(state.waiting.pop_back());
      send_erase(slot, desc, out);
    end
  endfunction

  // Pending burst that never started, erased with the relock flag
  function void give_up(int slot, ref bmcd_vv_beat out[$]);
    bit [BMCD_DESC_W-1:0] desc;
    desc = slots[slot].pending_desc;
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    slots[slot].pending = 0;
    stat_missed++;
    send_erase(slot, desc, out);
  endfunction

  // Burst started but short of its symbols, erased with the relock flag
  function void cut(int slot, ref bmcd_vv_beat out[$]);
    bit [BMCD_DESC_W-1:0] desc;
    desc = slots[slot].burst.desc;
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    slots[slot].burst = null;
    send_erase(slot, desc, out);
  endfunction

  // Tag after a frame and tick, frames compared modulo 256
  static function bit tag_after_tick(bit [BMCD_TAG_W-1:0] tag, int frame, longint tick);
    bit [7:0] frames;
    frames = 8'(tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]) - 8'(frame);
    if (frames == 0) return longint'(tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]) > tick;
    return frames < 128;
  endfunction

  static function bit tag_after(bit [BMCD_TAG_W-1:0] tag, bit [BMCD_DESC_W-1:0] desc);
    return tag_after_tick(tag, bmcd_desc_fields::frame(desc), bmcd_desc_fields::start(desc));
  endfunction

  static function bit tag_at(bit [BMCD_TAG_W-1:0] tag, bit [BMCD_DESC_W-1:0] desc);
    return tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] == bmcd_desc_fields::frame(desc) &&
        tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] == bmcd_desc_fields::start(desc);
  endfunction

  // Tick of a burst's last symbol, 2, 4 or 8 ticks per symbol
  static function longint last_tick(bit [BMCD_DESC_W-1:0] desc);
    return longint'(bmcd_desc_fields::start(desc)) +
        longint'(bmcd_desc_fields::length(desc) - 1) * (2 << bmcd_desc_fields::rate(desc));
  endfunction

  // Silence token entering its lane in a cycle: cut, give up, then L symbols of no burst
  function bmcd_vv_token silence(int slot, longint cycle, ref bmcd_vv_beat out[$]);
    bmcd_vv_slot state;
    bmcd_vv_token made;
    state = slots[slot];
    made = new(slot);
    token = made;
    marker_token = 0;
    incoming = null;
    input_first = cycle;
    if (state.burst != null) cut(slot, out);
    if (state.pending) give_up(slot, out);
    for (int n = 0; n < ((half_window > 0) ? half_window : 1); n++) begin
      state.symbols++;
      step(state);
      while (state.waiting.size() > 0 && state.waiting[0].due <= state.symbols)
        finish(slot, state.waiting.pop_front(), out);
    end
    token = null;
    return made;
  endfunction

  function void unit_pulse(longint cycle);
    if (timing != null) timing.pulse(cycle);
  endfunction

  // One post beat in. Without lane schedules it is worked on at once, and otherwise it waits in
  // its lane until run reaches its leave cycle.
  function void put(bmcd_post_beat beat, ref bmcd_vv_beat out[$]);
    bmcd_vv_input waiting;
    token = null;
    marker_token = 0;
    incoming = null;
    if (timing == null) begin
      take(beat, out);
      return;
    end
    waiting = new();
    waiting.slot = beat.slot;
    waiting.cycle = beat.leave;
    waiting.beat = beat;
    waiting.token = null;
    waiting.at_once = null;
    timing.add_input(waiting);
  endfunction

  // Work on the inputs and silence tokens of both lanes in cycle order up to a cycle before
  // which every input is known, and send the beats whose cycles come before it
  function void run(longint limit, ref bmcd_vv_beat out[$]);
    bmcd_vv_lane_clock lane;
    longint next;
    longint cycle;
    int slot;
    if (timing == null) return;
    foreach (timing.lanes[l]) begin
      lane = timing.lanes[l];
      forever begin
        next  = lane.next_cycle();
        cycle = lane.entry(((next < limit - 1) ? next : limit - 1), slot);
        if (cycle >= 0) begin
          lane.enter(cycle, silence(32 * l + slot, cycle, out));
          continue;
        end
        if (next >= limit) break;
        incoming = lane.inputs.pop_front();
        token = null;
        marker_token = 0;
        input_first = incoming.cycle;
        take(incoming.beat, out);
        incoming.token = token;
        lane.take(incoming);
        token = null;
        incoming = null;
      end
      lane.run_output(limit);
    end
    if (limit > timing.reached) timing.reached = limit;
  endfunction

  function void take(bmcd_post_beat beat, ref bmcd_vv_beat out[$]);
    bmcd_vv_slot state;
    int flags;
    int kind;
    state = slots[beat.slot];
    if (beat.marker) begin
      flags = bmcd_desc_fields::flags(beat.desc);
      kind = bmcd_desc_fields::kind(beat.desc);

      // Erase at once, plan errors whatever their type
      if (flags[BMCD_FLAG_PLAN_ERROR]) begin
        send_erase(beat.slot, beat.desc, out, 1);
        return;
      end
      if (flags[BMCD_FLAG_ERASE]) begin
        if (kind == BMCD_TYPE_DATA) send_erase(beat.slot, beat.desc, out, 1);
        return;
      end
      if (kind != BMCD_TYPE_DATA) return;

      // Abort or open, one work cycle either way
      if (timing != null) begin
        token = new(beat.slot);
        token.work = 1;
        marker_token = 1;
      end
      if (flags[BMCD_FLAG_RELOCK]) begin
        abort(beat.slot, beat.desc, out);
        return;
      end
      if (state.pending) give_up(beat.slot, out);
      state.pending_desc = beat.desc;
      state.pending = 1;
      return;
    end
    if (!beat.on_time) return;
    state.symbols++;
    if (timing != null) token = new(beat.slot);

    // Cut a burst short of its symbols, ahead of any give-up
    if (state.burst != null && ((state.pending && tag_at(beat.tag, state.pending_desc)) ||
        tag_after_tick(beat.tag, bmcd_desc_fields::frame(state.burst.desc),
                       last_tick(state.burst.desc))))
      cut(beat.slot, out);

    // Give up a pending burst whose start has passed
    if (state.pending && tag_after(beat.tag, state.pending_desc)) give_up(beat.slot, out);

    // Start the pending burst on its own first symbol
    if (state.pending && tag_at(beat.tag, state.pending_desc)) begin
      state.burst = new();
      state.burst.desc = state.pending_desc;
      state.burst.length = bmcd_desc_fields::length(state.pending_desc);
      state.burst.points = (bmcd_desc_fields::modulation(state.pending_desc) == BMCD_MOD_8PSK) ? 8 :
          4;
      state.burst.marked = 0;
      state.burst.coef_error = 0;
      state.burst.first_symbol = state.symbols;
      state.pending = 0;
      stat_bursts++;
    end

    // Polar form of the symbol
    if (state.burst != null) begin
      int z;
      longint magnitude;
      bmcd_vv_math::cordic(bmcd_sext(beat.data_i, 16), bmcd_sext(beat.data_q, 16), z, magnitude);
      state.burst.angle.push_back(((z + 8) >> 4) % 4096);
      state.burst.magnitude.push_back(int'(magnitude >> 2));
      state.burst.marked += beat.saturated;
      state.burst.coef_error |= beat.coef_error;
      if (state.burst.angle.size() == state.burst.length) begin
        state.burst.due = state.symbols + half_window;
        state.waiting.push_back(state.burst);
        state.burst = null;
      end
    end

    // The last decision leaves L symbols after the burst's last symbol
    step(state);
    while (state.waiting.size() > 0 && state.waiting[0].due <= state.symbols)
      finish(beat.slot, state.waiting.pop_front(), out);
  endfunction

  // Decisions of a whole burst
  function void finish(int slot, bmcd_vv_burst burst, ref bmcd_vv_beat out[$]);
    int m;
    int w;
    int length;
    int unit_index[];
    longint sum_x;
    longint sum_y;
    int big_angle;
    longint unused;
    int previous;
    int phi;
    int step;
    int derotated;
    int decision[];
    int x[];
    int y[];
    int q;
    int quarter;
    longint u;
    longint v;
    longint rx;
    longint ry;
    longint sum_u;
    longint sum_v;
    int difference;
    bmcd_vv_beat beat;

    m = burst.points;
    w = (m == 8) ? 13 : 14;
    length = burst.length;
    unit_index = new[length];
    decision = new[length];
    x = new[length];
    y = new[length];
    foreach (unit_index[j]) unit_index[j] = ((((m * burst.angle[j]) % 4096) + 8) >> 4) % 256;

    previous = 0;
    sum_u = 0;
    sum_v = 0;
    for (int k = 0; k < length; k++) begin
      // Window sum truncated at the burst edges
      sum_x = 0;
      sum_y = 0;
      for (int j = k - half_window; j <= k + half_window; j++)
      if (j >= 0 && j < length) begin
        sum_x += unit_cos[unit_index[j]];
        sum_y += unit_sin[unit_index[j]];
      end
      if (sum_x == 0 && sum_y == 0) big_angle = 0;
      else bmcd_vv_math::cordic(sum_x, sum_y, big_angle, unused);

      // Nearest candidate to the previous estimate
      step = ((big_angle >> (16 - w)) - previous) % (1 << w);
      if (step < 0) step += 1 << w;
      if (step >= (1 << (w - 1))) step -= 1 << w;
      phi = ((previous + step) % 65536 + 65536) % 65536;
      previous = phi;

      derotated = ((burst.angle[k] - (((phi + 8) >> 4) % 4096)) % 4096 + 4096) % 4096;
      decision[k] = ((derotated * m + 2048) >> 12) % m;
      q = ((derotated + 2) >> 2) % 1024;
      x[k] = int'((longint'(burst.magnitude[k]) * rebuild_cos[q] + 1024) >>> 11);
      y[k] = int'((longint'(burst.magnitude[k]) * rebuild_sin[q] + 1024) >>> 11);

      // Rotate onto the decision for the Es/N0 sums
      quarter = (m == 8) ? decision[k] >> 1 : decision[k];
      case (quarter)
        0: begin
          rx = x[k];
          ry = y[k];
        end
        1: begin
          rx = y[k];
          ry = -x[k];
        end
        2: begin
          rx = -x[k];
          ry = -y[k];
        end
        default: begin
          rx = -y[k];
          ry = x[k];
        end
      endcase
      if (m == 8 && decision[k] % 2 == 1) begin
        u = (181 * (rx + ry)) >>> 8;
        v = (181 * (ry - rx)) >>> 8;
      end else begin
        u = rx;
        v = ry;
      end
      sum_u += u;
      sum_v += v * v;
    end

    // Open, symbols, close
    beat = new();
    beat.kind = BMCD_VV_OPEN;
    beat.slot = slot;
    beat.modulation = bmcd_desc_fields::modulation(burst.desc);
    beat.desc = burst.desc;
    place(burst, 0, beat);
    out.push_back(beat);
    for (int k = 1; k < length; k++) begin
      difference = ((decision[k] - decision[k-1]) % m + m) % m;
      beat = new();
      beat.kind = BMCD_VV_SYMBOL;
      beat.slot = slot;
      beat.modulation = bmcd_desc_fields::modulation(burst.desc);
      beat.current_x = x[k];
      beat.current_y = y[k];
      beat.previous_x = x[k-1];
      beat.previous_y = y[k-1];
      beat.decision = difference ^ (difference >> 1);
      beat.last = (k == length - 1);
      place(burst, k, beat);
      out.push_back(beat);
    end
    beat = new();
    beat.kind = BMCD_VV_CLOSE;
    beat.slot = slot;
    beat.modulation = bmcd_desc_fields::modulation(burst.desc);
    beat.esn0 = esn0_code(sum_u, sum_v, length);
    beat.marked = burst.marked;
    beat.coef_error = burst.coef_error;
    place(burst, length - 1, beat);
    beat.after = 1;
    out.push_back(beat);
  endfunction

  static function int esn0_code(longint sum_u, longint sum_v, int length);
    longint q;
    longint code;
    if (sum_u <= 0) return 0;
    if (sum_v == 0) return 255;
    q = 2 * bmcd_vv_math::lg(sum_u) - bmcd_vv_math::lg(length) - bmcd_vv_math::lg(sum_v) - 32;
    code = 40 + ((771 * q) >>> 11);
    if (code < 0) code = 0;
    if (code > 255) code = 255;
    return int'(code);
  endfunction
endclass
