// Plan model, checker rules and plan generator

localparam int PLAN_TIME_SLOTS = 32;
localparam int MONITOR_CONTEXTS = 8;
localparam int MONITOR_TAIL = 8;
localparam int ISSUE_OFFSET = 1;

// Reject cause bits
localparam int CAUSE_MALFORMED = 0;
localparam int CAUSE_UNCORRECTABLE = 1;
localparam int CAUSE_MONITOR = 2;
localparam int CAUSE_RATE_GUARD = 3;
localparam int CAUSE_GAP = 4;

// Enable margins in ticks, by rate code
localparam int MARGIN_OPEN[3] = '{20, 61, 139};
localparam int MARGIN_CLOSE_DATA[3] = '{60, 117, 227};
localparam int MARGIN_CLOSE_ACQ[3] = '{44, 85, 163};
localparam int MARGIN_CLOSE_SYNC[3] = '{28, 53, 99};

// Plan entry fields
class bmcd_entry;
  static function bit [31:0] pack(int kind, int rate, int modulation, int length, int terminal);
    bit [31:0] entry;
    entry = '0;
    if (kind == BMCD_TYPE_EMPTY) return entry;
    entry[BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W] = 2'(kind);
    entry[BMCD_PLAN_RATE_LSB+:BMCD_RATE_W] = 2'(rate);
    entry[BMCD_PLAN_MOD_LSB+:BMCD_MOD_W] = 2'(modulation);
    entry[BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W] = 8'(length - 1);
    entry[BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W] = 12'(terminal);
    return entry;
  endfunction

  static function int kind(bit [31:0] entry);
    return int'(entry[BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W]);
  endfunction
  static function int rate(bit [31:0] entry);
    return int'(entry[BMCD_PLAN_RATE_LSB+:BMCD_RATE_W]);
  endfunction
  static function int modulation(bit [31:0] entry);
    return int'(entry[BMCD_PLAN_MOD_LSB+:BMCD_MOD_W]);
  endfunction
  static function int length(bit [31:0] entry);
    return int'(entry[BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W]) + 1;
  endfunction
  static function int terminal(bit [31:0] entry);
    return int'(entry[BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W]);
  endfunction
  static function int reserved(bit [31:0] entry);
    return int'(entry[31:BMCD_PLAN_RSVD_LSB]);
  endfunction

  static function int symbol_ticks(int rate);
    return 2 << rate;
  endfunction

  static function bit monitor(bit [31:0] entry);
    return kind(entry) == BMCD_TYPE_SYNC || kind(entry) == BMCD_TYPE_ACQ;
  endfunction
endclass

// One plan bank with its frame settings
class bmcd_plan_bank;
  int n_ts;
  int l_ts;
  bit [31:0] entry[PLAN_TIME_SLOTS][BMCD_SLOTS];
  // Entries written with a double-bit error
  bit broken[PLAN_TIME_SLOTS][BMCD_SLOTS];
  int generation;
  string label;

  function new(int n_ts = 16, int l_ts = 64);
    this.n_ts = n_ts;
    this.l_ts = l_ts;
    generation = 0;
    label = "empty";
    foreach (entry[t, s]) begin
      entry[t][s] = '0;
      broken[t][s] = 0;
    end
  endfunction

  function bmcd_plan_bank copy();
    bmcd_plan_bank other;
    other = new(n_ts, l_ts);
    other.entry = entry;
    other.broken = broken;
    other.generation = generation;
    other.label = label;
    return other;
  endfunction

  function int slot_ticks();
    return BMCD_UNIT_TICKS * l_ts;
  endfunction

  function int frame_ticks();
    return BMCD_UNIT_TICKS * n_ts * l_ts;
  endfunction

  function longint frame_cycles();
    return longint'(BMCD_UNIT_CYCLES) * n_ts * l_ts;
  endfunction

  // Symbol capacity of a time slot at a rate
  function int capacity(int rate);
    int symbols;
    symbols = (4 * l_ts) >> rate;
    return (symbols > BMCD_MAX_BURST) ? BMCD_MAX_BURST : symbols;
  endfunction

  // Longest data burst, which in build A leaves room for the header and 4 symbols of lateness
  function int data_capacity(int rate);
    int symbols;
    symbols = ((4 * l_ts) >> rate) - (BUILD_A ? PREAMBLE_HEADER + PREAMBLE_LATE : 0);
    return (symbols > BMCD_MAX_BURST) ? BMCD_MAX_BURST : symbols;
  endfunction

  function bit data_burst(int t, int s);
    return t < n_ts && bmcd_entry::kind(entry[t][s]) == BMCD_TYPE_DATA;
  endfunction

  function int bursts(int kind);
    int count;
    count = 0;
    for (int t = 0; t < n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) if (bmcd_entry::kind(entry[t][s]) == kind) count++;
    return count;
  endfunction

  // Rate already used by a slot, or -1
  function int slot_rate(int s);
    for (int t = 0; t < n_ts; t++)
      if (bmcd_entry::kind(entry[t][s]) != BMCD_TYPE_EMPTY && bmcd_entry::rate(entry[t][s]) < 3)
        return bmcd_entry::rate(entry[t][s]);
    return -1;
  endfunction

  function string describe();
    return $sformatf("plan %0d (%s) N_TS %0d L_TS %0d, %0d data, %0d sync, %0d acq", generation,
                     label, n_ts, l_ts, bursts(BMCD_TYPE_DATA), bursts(BMCD_TYPE_SYNC),
                     bursts(BMCD_TYPE_ACQ));
  endfunction
endclass

// Outcome of a check
class bmcd_check_result;
  int causes;
  int first_entry;
  // Cause of the first entry at fault, and whether a pair across the frame edge named it
  int first_cause;
  bit first_edge;
  // Rate guards between the two readings of the guard rule
  bit doubtful;

  function new();
    causes = 0;
    first_entry = -1;
    first_cause = -1;
    first_edge = 0;
    doubtful = 0;
  endfunction

  function bit passed();
    return causes == 0;
  endfunction
endclass

// The commit checker rules, written from the plan description
class bmcd_plan_checker;

  // One burst of a slot on the plan's time line
  typedef struct {
    int time_slot;
    int start;
    int stop;
    int rate;
    int kind;
  } burst_span_t;

  static function void fault(bmcd_check_result result, int cause, int address, bit across_edge = 0);
    result.causes |= 1 << cause;
    // A monitor overload belongs to a time slot and names no entry
    if (cause == CAUSE_MONITOR) return;

    // The checker reads slot by slot, so the first fault is the first in that order
    if (result.first_entry < 0 ||
        read_order(address / 64, address % 64) < read_order(result.first_entry / 64,
                                                            result.first_entry % 64)) begin
      result.first_entry = address;
      result.first_cause = cause;
      result.first_edge = across_edge;
    end
  endfunction

  // Entry address in checker read order, slot by slot
  static function int read_order(int t, int s);
    return s * PLAN_TIME_SLOTS + t;
  endfunction

  static function bit malformed(bmcd_plan_bank plan, int t, int s);
    bit [31:0] e;
    int r;
    e = plan.entry[t][s];
    if (bmcd_entry::reserved(e) != 0) return 1;
    if (bmcd_entry::kind(e) == BMCD_TYPE_EMPTY) return 0;
    r = bmcd_entry::rate(e);
    if (r == 3) return 1;
    if (bmcd_entry::modulation(e) > 1) return 1;
    if (BUILD_A && bmcd_entry::kind(e) == BMCD_TYPE_DATA)
      return ((bmcd_entry::length(e) + PREAMBLE_HEADER + PREAMBLE_LATE) << (r + 1)) >
          plan.slot_ticks();
    return (bmcd_entry::length(e) << (r + 1)) > plan.slot_ticks();
  endfunction

  // Bursts of one slot in time order
  static function void spans(bmcd_plan_bank plan, int s, ref burst_span_t list[$]);
    burst_span_t span;
    bit [31:0] e;
    list.delete();
    for (int t = 0; t < plan.n_ts; t++) begin
      e = plan.entry[t][s];
      if (bmcd_entry::kind(e) == BMCD_TYPE_EMPTY || plan.broken[t][s]) continue;
      if (malformed(plan, t, s)) continue;
      span.time_slot = t;
      span.start = t * plan.slot_ticks();
      span.rate = bmcd_entry::rate(e);
      span.kind = bmcd_entry::kind(e);
      span.stop = span.start + (bmcd_entry::length(e) << (span.rate + 1));
      if (BUILD_A && span.kind == BMCD_TYPE_DATA)
        span.stop += PREAMBLE_HEADER << (span.rate + 1);
      list.push_back(span);
    end
  endfunction

  // Guard of the plan description and of the post description, in ticks of plain gap
  static function int guard_plan(burst_span_t old_burst, burst_span_t new_burst, bit data_close);
    int close;
    close = data_close ? MARGIN_CLOSE_DATA[old_burst.rate] :
        (old_burst.kind == BMCD_TYPE_ACQ) ? MARGIN_CLOSE_ACQ[old_burst.rate] :
        (old_burst.kind == BMCD_TYPE_SYNC) ? MARGIN_CLOSE_SYNC[old_burst.rate] :
        MARGIN_CLOSE_DATA[old_burst.rate];
    // A build A data burst opens with a marker lead of 4 symbols instead of 8
    if (BUILD_A && new_burst.kind == BMCD_TYPE_DATA)
      return close + MARGIN_OPEN[new_burst.rate] + 8 - 4 * bmcd_entry::symbol_ticks(new_burst.rate);
    return close + MARGIN_OPEN[new_burst.rate] + 8;
  endfunction

  static function int guard_post(burst_span_t old_burst, burst_span_t new_burst);
    int t_old;
    int t_new;
    int f_old;
    int f_new;
    int tail;
    int lead;
    t_old = bmcd_entry::symbol_ticks(old_burst.rate);
    t_new = bmcd_entry::symbol_ticks(new_burst.rate);
    f_old = chain_delay(old_burst.rate) - 12;
    f_new = chain_delay(new_burst.rate) - 12;
    tail = (old_burst.kind == BMCD_TYPE_ACQ) ? 8 * t_old : 16 * t_old;
    lead = (BUILD_A && new_burst.kind == BMCD_TYPE_DATA) ? 4 : 8;
    // Post counts from the last symbol's on-time tick, one symbol before the plain gap
    return tail + f_old + 13 + lead * t_new + 8 * ((f_new - 12 + 7) / 8) - t_old;
  endfunction

  static function int chain_delay(int rate);
    case (rate)
      0: return BMCD_CHAIN_DELAY_4096;
      1: return BMCD_CHAIN_DELAY_2048;
      default: return BMCD_CHAIN_DELAY_1024;
    endcase
  endfunction

  // The build A gap between bursts at one rate has a cause of its own
  static function int guard_cause(burst_span_t old_burst, burst_span_t new_burst);
    return (old_burst.rate == new_burst.rate) ? CAUSE_GAP : CAUSE_RATE_GUARD;
  endfunction

  // Guard between two bursts with a given gap: 0 pass, 1 reject, 2 doubtful
  static function int guard_verdict(burst_span_t old_burst, burst_span_t new_burst, int gap);
    int low;
    int high;
    int values[3];
    if (BUILD_A && gap < PREAMBLE_GAP * bmcd_entry::symbol_ticks((old_burst.rate > new_burst.rate) ?
        old_burst.rate : new_burst.rate))
      return 1;
    if (old_burst.rate == new_burst.rate) return 0;
    values[0] = guard_plan(old_burst, new_burst, 1);
    values[1] = guard_plan(old_burst, new_burst, 0);
    values[2] = guard_post(old_burst, new_burst);
    low = values[0];
    high = values[0];
    foreach (values[i]) begin
      if (values[i] < low) low = values[i];
      if (values[i] > high) high = values[i];
    end
    if (gap >= high) return 0;
    if (gap < low) return 1;
    return 2;
  endfunction

  // Monitor window of a burst as time slots touched, relative to its own, and whether it overlaps
  // its own repetition in the next frame
  static function void window_reach(bmcd_plan_bank plan, int t, int s, output bit back,
                                    output bit spill, output bit repeats);
    bit [31:0] e;
    int r;
    int stop;
    int tail;
    e = plan.entry[t][s];
    r = bmcd_entry::rate(e);
    tail = MONITOR_TAIL + ((bmcd_entry::kind(e) == BMCD_TYPE_ACQ) ? 8 * bmcd_entry::symbol_ticks(r) : 0);
    stop = (bmcd_entry::length(e) << (r + 1)) + tail;
    back = 1;
    spill = stop > plan.slot_ticks();
    repeats = (8 << (r + 1)) + stop > plan.frame_ticks();
  endfunction

  // Windows touching each time slot, counted once in every time slot they touch, and the terms
  // of the frame edge: windows of the last time slot that touch time slot 0 only by spilling
  // through the wrap, spilling windows of the last time slot, windows of time slot 0 that touch
  // the last time slot only by reaching back through the wrap, and all windows of time slot 0
  static function void demand(bmcd_plan_bank plan, ref int count[PLAN_TIME_SLOTS],
                              output int wrap_spill, output int last_spill, output int wrap_back,
                              output int first_all);
    bit back;
    bit spill;
    bit repeats;
    bit touched[PLAN_TIME_SLOTS];
    foreach (count[t]) count[t] = 0;
    wrap_spill = 0;
    last_spill = 0;
    wrap_back = 0;
    first_all = 0;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        if (!bmcd_entry::monitor(plan.entry[t][s]) || plan.broken[t][s]) continue;
        if (malformed(plan, t, s)) continue;
        window_reach(plan, t, s, back, spill, repeats);
        foreach (touched[i]) touched[i] = 0;
        touched[t] = 1;
        touched[(t+plan.n_ts-1)%plan.n_ts] = 1;
        if (spill) touched[(t+1)%plan.n_ts] = 1;
        foreach (touched[i]) if (touched[i]) count[i]++;

        // With one time slot a window longer than the frame meets its own repetition
        if (plan.n_ts == 1 && repeats) count[0]++;
        if (t == plan.n_ts - 1 && spill) last_spill++;
        if (t == plan.n_ts - 1 && spill && plan.n_ts >= 3) wrap_spill++;
        if (t == 0) first_all++;
        if (t == 0 && (plan.n_ts >= 3 || (plan.n_ts == 2 && !spill))) wrap_back++;
      end
  endfunction

  // Check a shadow plan against the rules and against the active plan it follows
  static function bmcd_check_result check(bmcd_plan_bank shadow, bmcd_plan_bank active, bit build_a = 0);
    bmcd_check_result result;
    int count[PLAN_TIME_SLOTS];
    int active_count[PLAN_TIME_SLOTS];
    int wrap_spill;
    int last_spill;
    int wrap_back;
    int first_all;
    int active_wrap_spill;
    int active_last_spill;
    int active_wrap_back;
    int active_first_all;
    int last;
    int active_last;
    int gap;
    int verdict;
    burst_span_t list[$];
    burst_span_t old_list[$];
    burst_span_t previous;
    result = new();

    // Malformed and uncorrectable entries
    for (int s = 0; s < BMCD_SLOTS; s++)
      for (int t = 0; t < shadow.n_ts; t++) begin
        if (shadow.broken[t][s]) fault(result, CAUSE_UNCORRECTABLE, 64 * t + s);
        else if (malformed(shadow, t, s)) fault(result, CAUSE_MALFORMED, 64 * t + s);
      end

    // Monitor demand, own wrap and the frame edge at which the plan takes over
    demand(shadow, count, wrap_spill, last_spill, wrap_back, first_all);
    demand(active, active_count, active_wrap_spill, active_last_spill, active_wrap_back,
           active_first_all);
    last = shadow.n_ts - 1;
    active_last = active.n_ts - 1;
    for (int t = 0; t < shadow.n_ts; t++)
      if (count[t] > MONITOR_CONTEXTS) fault(result, CAUSE_MONITOR, 64 * t);
    if (count[0] - wrap_spill + active_last_spill > MONITOR_CONTEXTS) fault(result, CAUSE_MONITOR, 0);
    if (active_count[active_last] - active_wrap_back + first_all > MONITOR_CONTEXTS)
      fault(result, CAUSE_MONITOR, 64 * last);

    // Rate guard inside the plan, across its own wrap and after the active plan. A pair across
    // the frame edge is placed at the slot's entry in the last time slot, where the checker ends
    // the slot.
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      spans(shadow, s, list);
      if (list.size() == 0) continue;
      for (int i = 1; i < list.size(); i++) begin
        gap = list[i].start - list[i-1].stop;
        verdict = guard_verdict(list[i-1], list[i], gap);
        if (verdict == 1) fault(result, guard_cause(list[i-1], list[i]), 64 * list[i].time_slot + s);
        if (verdict == 2) result.doubtful = 1;
      end
      previous = list[list.size()-1];
      gap = shadow.frame_ticks() - previous.stop + list[0].start;
      verdict = guard_verdict(previous, list[0], gap);
      if (verdict == 1) fault(result, guard_cause(previous, list[0]), 64 * last + s, 1);
      if (verdict == 2) result.doubtful = 1;
      spans(active, s, old_list);
      if (old_list.size() == 0) continue;
      previous = old_list[old_list.size()-1];
      gap = active.frame_ticks() - previous.stop + list[0].start;
      verdict = guard_verdict(previous, list[0], gap);
      if (verdict == 1) fault(result, guard_cause(previous, list[0]), 64 * last + s, 1);
      if (verdict == 2) result.doubtful = 1;
    end

    // A monitor overload alone names entry 0
    if (!result.passed() && result.first_entry < 0) begin
      result.first_entry = 0;
      result.first_cause = CAUSE_MONITOR;
    end
    return result;
  endfunction
endclass

// Kinds of broken plans
typedef enum int {
  BREAK_RESERVED,
  BREAK_RATE,
  BREAK_MODULATION,
  BREAK_LENGTH,
  BREAK_MONITOR_SLOT,
  BREAK_MONITOR_NEIGHBOUR,
  BREAK_MONITOR_EDGE,
  BREAK_RATE_GUARD,
  BREAK_RATE_GUARD_EDGE,
  BREAK_UNCORRECTABLE
} bmcd_break_e;

// Random plans inside and outside the checker rules
class bmcd_plan_generator;
  int generation;
  int terminals;

  function new(int terminals = 4096);
    generation = 0;
    this.terminals = terminals;
  endfunction

  function int random_length(bmcd_plan_bank plan, int rate, bit full);
    int capacity;
    capacity = plan.data_capacity(rate);
    // Keep the build A gap to a burst in the next time slot
    if (BUILD_A && capacity > ((4 * plan.l_ts) >> rate) - PREAMBLE_HEADER - PREAMBLE_GAP)
      capacity = ((4 * plan.l_ts) >> rate) - PREAMBLE_HEADER - PREAMBLE_GAP;
    if (capacity < 2) $fatal(1, "plan generator: L_TS %0d holds no burst at rate code %0d", plan.l_ts, rate);
    if (full) return capacity;
    return 2 + $urandom % (capacity - 1);
  endfunction

  // Rate of a slot's last burst in a plan, or -1
  static function int last_rate(bmcd_plan_bank plan, int s);
    for (int t = plan.n_ts - 1; t >= 0; t--)
      if (bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_EMPTY)
        return bmcd_entry::rate(plan.entry[t][s]);
    return -1;
  endfunction

  // Quiet time slots that cover the longest rate guard
  static function int quiet_slots(bmcd_plan_bank plan);
    int longest;
    longest = MARGIN_CLOSE_DATA[2] + MARGIN_OPEN[2] + 8;
    return (longest + plan.slot_ticks() - 1) / plan.slot_ticks();
  endfunction

  // A data plan with one rate per slot; a slot that changes rate from the active plan starts late
  function bmcd_plan_bank data_plan(bmcd_plan_bank active, int n_ts, int l_ts, int occupancy_percent,
                               bit full_length, bit keep_rates);
    bmcd_plan_bank plan;
    int rate;
    int previous_rate;
    int first;
    plan = new(n_ts, l_ts);
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      previous_rate = last_rate(active, s);
      rate = (keep_rates && previous_rate >= 0) ? previous_rate : $urandom % 3;
      first = (previous_rate >= 0 && previous_rate != rate) ? quiet_slots(plan) : 0;
      for (int t = first; t < n_ts; t++) begin
        if ($urandom % 100 >= occupancy_percent) continue;
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, $urandom % 2,
                                            random_length(plan, rate, full_length),
                                            $urandom % terminals);
      end
    end
    return finish(plan, "data");
  endfunction

  // Sprinkle monitor bursts into empty entries while the checker still passes
  function void add_monitors(bmcd_plan_bank plan, bmcd_plan_bank active, int wanted);
    bmcd_check_result result;
    int t;
    int s;
    int rate;
    int tries;
    bit [31:0] saved;
    tries = 0;
    while (wanted > 0 && tries < 2000) begin
      tries++;
      t = $urandom % plan.n_ts;
      s = $urandom % BMCD_SLOTS;
      if (bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_EMPTY) continue;
      rate = plan.slot_rate(s);
      if (rate < 0) rate = $urandom % 3;
      saved = plan.entry[t][s];
      plan.entry[t][s] = bmcd_entry::pack(($urandom % 2) ? BMCD_TYPE_SYNC : BMCD_TYPE_ACQ, rate,
                                          BMCD_MOD_QPSK, ($urandom % 2) ? 128 : 64,
                                          $urandom % terminals);
      if (bmcd_plan_checker::malformed(plan, t, s)) begin
        plan.entry[t][s] = saved;
        continue;
      end
      result = bmcd_plan_checker::check(plan, active);
      if (!result.passed() || result.doubtful) plan.entry[t][s] = saved;
      else wanted--;
    end
  endfunction

  function bmcd_plan_bank finish(bmcd_plan_bank plan, string label);
    generation++;
    plan.generation = generation;
    plan.label = label;
    return plan;
  endfunction

  // A valid random plan that follows the active one
  function bmcd_plan_bank valid_plan(bmcd_plan_bank active, int n_ts, int l_ts, int occupancy_percent,
                                int monitors, bit keep_rates = 1, bit full_length = 0);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    for (int attempt = 0; attempt < 20; attempt++) begin
      plan = data_plan(active, n_ts, l_ts, occupancy_percent, full_length, keep_rates);
      add_monitors(plan, active, monitors);
      result = bmcd_plan_checker::check(plan, active);
      if (result.passed() && !result.doubtful) return plan;
    end
    $fatal(1, "plan generator: no valid plan after 20 attempts");
    return null;
  endfunction

  // A plan that breaks one rule, with the cause the checker must report
  function bmcd_plan_bank broken_plan(bmcd_plan_bank active, bmcd_break_e kind, int n_ts, int l_ts,
                                 output int cause);
    bmcd_check_result result;
    bmcd_plan_bank plan;
    for (int attempt = 0; attempt < 50; attempt++) begin
      plan = break_once(active, kind, n_ts, l_ts, cause);
      result = bmcd_plan_checker::check(plan, active);
      if (result.causes == (1 << cause) && !result.doubtful) return finish(plan, kind.name());
    end
    $fatal(1, "plan generator: cannot build a %s plan", kind.name());
    return null;
  endfunction

  function bmcd_plan_bank break_once(bmcd_plan_bank active, bmcd_break_e kind, int n_ts, int l_ts,
                                output int cause);
    bmcd_plan_bank plan;
    int t;
    int s;
    int rate;
    plan = data_plan(active, n_ts, l_ts, 50, 0, 1);
    t = 1 + $urandom % (n_ts - 2);
    s = $urandom % BMCD_SLOTS;
    cause = CAUSE_MALFORMED;
    case (kind)
      BREAK_RESERVED: begin
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, 0, 8, 1);
        plan.entry[t][s][BMCD_PLAN_RSVD_LSB+$urandom%6] = 1'b1;
      end
      BREAK_RATE: begin
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, 0, 8, 1);
        plan.entry[t][s][BMCD_PLAN_RATE_LSB+:BMCD_RATE_W] = 2'd3;
      end
      BREAK_MODULATION: begin
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, 0, 8, 1);
        plan.entry[t][s][BMCD_PLAN_MOD_LSB+:BMCD_MOD_W] = 2'(2 + $urandom % 2);
      end
      BREAK_LENGTH: begin
        rate = last_rate(active, s);
        if (rate < 0) rate = 2;
        // One symbol more than the time slot holds needs a capacity below the 256-symbol field
        if (plan.data_capacity(rate) >= BMCD_MAX_BURST) rate = 2;
        clear_slot(plan, s);
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, 0, plan.data_capacity(rate) + 1, 1);
      end
      BREAK_MONITOR_SLOT: begin
        cause = CAUSE_MONITOR;
        strip_monitors(plan);
        for (int i = 0; i < MONITOR_CONTEXTS + 1; i++) place_sync(plan, t, i);
      end
      BREAK_MONITOR_NEIGHBOUR: begin
        // Eight in one time slot and one in the slot before share the contexts
        cause = CAUSE_MONITOR;
        strip_monitors(plan);
        for (int i = 0; i < MONITOR_CONTEXTS; i++) place_sync(plan, t, i);
        place_sync(plan, t - 1, MONITOR_CONTEXTS);
      end
      BREAK_MONITOR_EDGE: begin
        // The plan alone passes, but eight windows of the active plan spill into time slot 0
        cause = CAUSE_MONITOR;
        strip_monitors(plan);
        for (int i = 0; i < MONITOR_CONTEXTS; i++) place_sync(plan, 0, i);
      end
      BREAK_RATE_GUARD: begin
        cause = CAUSE_RATE_GUARD;
        clear_slot(plan, s);
        rate = last_rate(active, s);
        if (rate < 0) rate = 2;
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, 0, plan.data_capacity(rate), 1);
        plan.entry[t+1][s] = bmcd_entry::pack(BMCD_TYPE_DATA, (rate + 1 + $urandom % 2) % 3, 0, 4,
                                              2);
      end
      BREAK_RATE_GUARD_EDGE: begin
        // The new first burst follows the active plan's last burst at another rate
        cause = CAUSE_RATE_GUARD;
        s = -1;
        for (int k = $urandom % BMCD_SLOTS, n = 0; n < BMCD_SLOTS && s < 0; n++, k = (k + 1) % BMCD_SLOTS)
          if (bmcd_entry::kind(active.entry[active.n_ts-1][k]) != BMCD_TYPE_EMPTY) s = k;
        if (s < 0) $fatal(1, "plan generator: active plan has no burst in its last time slot");
        rate = (bmcd_entry::rate(active.entry[active.n_ts-1][s]) + 1 + $urandom % 2) % 3;
        clear_slot(plan, s);
        plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, 0, 4, 3);
      end
      default: begin
        cause = CAUSE_UNCORRECTABLE;
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, 0, 8, 1);
        plan.broken[t][s] = 1;
      end
    endcase
    return plan;
  endfunction

  function void clear_slot(bmcd_plan_bank plan, int s);
    for (int t = 0; t < PLAN_TIME_SLOTS; t++) plan.entry[t][s] = '0;
  endfunction

  function void strip_monitors(bmcd_plan_bank plan);
    foreach (plan.entry[t, s]) if (bmcd_entry::monitor(plan.entry[t][s])) plan.entry[t][s] = '0;
  endfunction

  // Short synchronization burst at the slot's own rate, so no rate guard is touched
  function void place_sync(bmcd_plan_bank plan, int t, int s);
    int rate;
    rate = plan.slot_rate(s);
    if (rate < 0) rate = 0;
    plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_SYNC, rate, BMCD_MOD_QPSK, 16, 100 + s);
  endfunction

  // An active plan whose last time slot spills eight acquisition windows into the next frame
  function bmcd_plan_bank spilling_plan(int n_ts, int l_ts);
    bmcd_plan_bank plan;
    plan = new(n_ts, l_ts);
    for (int s = 0; s < MONITOR_CONTEXTS; s++)
      plan.entry[n_ts-1][s] = bmcd_entry::pack(BMCD_TYPE_ACQ, 0, BMCD_MOD_QPSK, plan.capacity(0),
                                               200 + s);
    return finish(plan, "spilling");
  endfunction
endclass
