// Burst plan, descriptors and slot enables

class bmcd_post_burst;
  int slot;
  int kind;
  int rate;
  int modulation;
  int length;
  int header;
  int terminal;
  int time_slot;
  longint start;
  bit [BMCD_DESC_W-1:0] desc;
  int markers;
  int on_time;
  // Cycle of the descriptor's desc_valid, -1 before its issue
  longint issued = -1;

  function int effective_rate();
    return (rate > 2) ? 2 : rate;
  endfunction

  function int symbol_ticks();
    return 2 << effective_rate();
  endfunction

  // Symbols on the air, with the preamble and unique word of a build A data burst
  function int span();
    return header + length;
  endfunction

  function longint last_symbol();
    return start + longint'(span() - 1) * symbol_ticks();
  endfunction

  function string describe();
    return $sformatf(
        "slot %0d ts %0d kind %0d rate %0d length %0d start %0d",
        slot,
        time_slot,
        kind,
        rate,
        length,
        start
    );
  endfunction
endclass

// Two bursts of one slot at different rates
class bmcd_post_rate_pair;
  bmcd_post_burst old_burst;
  bmcd_post_burst new_burst;
  longint gap;
  longint guard;
endclass

class bmcd_post_generator;
  localparam int POST_LANE_SLOTS = BMCD_SLOTS / 2;
  localparam int EXPIRY_SLOT = POST_LANE_SLOTS - 1;
  localparam int HOLD_COUNT = 52;
  bmcd_post_config cfg;
  bmcd_post_random rng;
  int frame_ticks;
  int frame_origin;
  int first_ts;
  longint first_tick;
  longint end_tick;
  bmcd_post_burst bursts[$];
  bmcd_post_burst issue_list[int][$];
  bmcd_post_rate_pair pairs[$];
  bit [BMCD_SLOTS-1:0] enables[longint];
  // Erasure queue test: the expiry, the lane 1 erasures that hold off its check, and the lane 0
  // issue in which every entry is uncorrectable
  int expiry_ts;
  bmcd_post_burst expiry_burst;
  // Erasure timing tests: the unit whose start issues the erasures, and the offsets in cycles
  longint erasure_unit;
  int erasure_offsets[$];
  bmcd_post_burst hold_list[$];
  bmcd_post_burst erased_list[$];
  // Forced-off test: bursts left out between their switch and their marker, with the unit in
  // which each must be erased, and bursts left out only before their start
  bmcd_post_burst forced_list[$];
  longint forced_units[$];
  bmcd_post_burst released_list[$];

  function new(bmcd_post_config cfg, bmcd_post_random rng);
    this.cfg = cfg;
    this.rng = rng;
    frame_ticks = cfg.frame_ticks();
  endfunction

  // Timing constants of the post and plan descriptions
  static function int chain_delay(int rate);
    case (rate)
      0: return BMCD_CHAIN_DELAY_4096;
      1: return BMCD_CHAIN_DELAY_2048;
      default: return BMCD_CHAIN_DELAY_1024;
    endcase
  endfunction

  function int marker_lead(int kind);
    return (kind == BMCD_TYPE_DATA) ? cfg.marker_lead_data : 8;
  endfunction

  function int open_ticks(int kind, int rate);
    return marker_lead(kind) * (2 << rate) + chain_delay(rate) - 24;
  endfunction

  static function int close_ticks(int kind, int rate);
    case (kind)
      BMCD_TYPE_DATA: return chain_delay(rate) + 16 * (2 << rate);
      BMCD_TYPE_ACQ: return chain_delay(rate) + 8 * (2 << rate);
      default: return chain_delay(rate);
    endcase
  endfunction

  function longint rate_guard(int old_kind, int old_rate, int new_kind, int new_rate);
    int tail;
    int fill;
    tail = ((old_kind == BMCD_TYPE_ACQ) ? 8 : 16) * (2 << old_rate);
    fill = 8 * ((chain_delay(new_rate) - 24 + 7) / 8);
    return tail + chain_delay(old_rate) - 12 + 13 + marker_lead(new_kind) * (2 << new_rate) + fill;
  endfunction

  function int capacity(int rate);
    int symbols;
    symbols = BMCD_UNIT_TICKS * cfg.l_ts / (2 << rate);
    return (symbols > BMCD_MAX_BURST) ? BMCD_MAX_BURST : symbols;
  endfunction

  function int last_ts();
    return first_ts + cfg.frames * cfg.n_ts;
  endfunction

  // Tag of an absolute tick counted from the origin frame
  function bit [BMCD_TAG_W-1:0] tag_of(longint tick);
    bit [BMCD_TAG_W-1:0] tag;
    tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] = BMCD_FRAME_W'(frame_origin + tick / frame_ticks);
    tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W]   = BMCD_TICK_W'(tick % frame_ticks);
    return tag;
  endfunction

  // Absolute tick of a tag, assuming it lies within 128 frames after the origin
  function longint tick_of(bit [BMCD_TAG_W-1:0] tag);
    int frames;
    frames = (int'(tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]) - frame_origin + 512) % 256;
    if (frames >= 192) frames -= 256;
    return longint'(frames) * frame_ticks + tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
  endfunction

  function int random_kind();
    int draw;
    draw = rng.below(100);
    if (draw < 70) return BMCD_TYPE_DATA;
    if (draw < 85) return BMCD_TYPE_SYNC;
    return BMCD_TYPE_ACQ;
  endfunction

  function int random_length(int rate);
    if (rng.percent(60)) return capacity(rate);
    return rng.range(1, capacity(rate));
  endfunction

  // Burst and its descriptor, outside the plan
  function bmcd_post_burst make_burst(int slot, int time_slot, int kind, int rate, int length,
                                      int avoid_terminal = -1, int flags = 0);
    bmcd_post_burst burst;
    burst = new();
    burst.slot = slot;
    burst.kind = kind;
    burst.rate = rate;
    burst.modulation = rng.below(2);
    burst.length = length;
    burst.header = (kind == BMCD_TYPE_DATA) ? cfg.header_symbols : 0;
    do burst.terminal = rng.below(1 << BMCD_TERMINAL_W); while (burst.terminal == avoid_terminal);
    burst.time_slot = time_slot;
    burst.start = longint'(BMCD_UNIT_TICKS) * cfg.l_ts * time_slot;
    burst.desc = bmcd_desc_fields::pack(
        kind,
        rate,
        burst.modulation,
        length,
        burst.terminal,
        slot,
        time_slot % cfg.n_ts,
        (frame_origin + time_slot / cfg.n_ts) % 256,
        BMCD_UNIT_TICKS * cfg.l_ts * (time_slot % cfg.n_ts),
        flags
    );
    return burst;
  endfunction

  function bmcd_post_burst add_burst(int slot, int time_slot, int kind, int rate, int length,
                                     int avoid_terminal = -1);
    bmcd_post_burst burst;
    int effective;
    longint first_unit;
    longint last_unit;
    burst = make_burst(slot, time_slot, kind, rate, length, avoid_terminal);
    bursts.push_back(burst);
    issue_list[time_slot].push_back(burst);

    // Enable from the opening block to the closing block
    effective = burst.effective_rate();
    first_unit = (burst.start - open_ticks(kind, effective)) / BMCD_UNIT_TICKS;
    last_unit = (burst.start + longint'(burst.span()) * burst.symbol_ticks() - 1 +
                 close_ticks(kind, effective)) / BMCD_UNIT_TICKS;
    for (longint unit = first_unit; unit <= last_unit; unit++) begin
      if (!enables.exists(unit)) enables[unit] = '0;
      enables[unit][slot] = 1'b1;
    end
    return burst;
  endfunction

  // Random bursts in one slot, with the rate guard wherever the rate changes
  function void plan_slot(int slot, int empty_pct, int fixed_rate, int from_ts);
    bmcd_post_burst previous;
    bmcd_post_burst longest;
    int rate;
    int kind;
    int effective;
    longint start;
    previous = null;
    longest  = null;
    for (int time_slot = from_ts; time_slot <= last_ts(); time_slot++) begin
      if (rng.percent(empty_pct)) continue;
      if (fixed_rate >= 0) rate = fixed_rate;
      else if (cfg.max_rate == 3 && rng.percent(5)) rate = 3;
      else rate = rng.below((cfg.max_rate < 2) ? cfg.max_rate + 1 : 3);
      effective = (rate > 2) ? 2 : rate;
      kind = random_kind();
      start = longint'(BMCD_UNIT_TICKS) * cfg.l_ts * time_slot;
      if (previous != null && previous.effective_rate() != effective)
        if (start - previous.last_symbol() < rate_guard(
                previous.kind, previous.effective_rate(), kind, effective
            ))
          continue;

      // A build A data burst can outlast the bursts planned after it
      if (longest != null && longest.effective_rate() != effective)
        if (start - longest.last_symbol() < rate_guard(
                longest.kind, longest.effective_rate(), kind, effective
            ))
          continue;
      previous = add_burst(slot, time_slot, kind, rate, random_length(effective));
      if (longest == null || previous.last_symbol() > longest.last_symbol()) longest = previous;
    end
  endfunction

  // Data bursts of one rate in every time slot, each as long as the build A plan allows, so the
  // planned end of one lies exactly 8 symbols before the start of the next, of another terminal
  function void plan_headed_slot(int slot, int from_ts);
    bmcd_post_burst previous;
    int rate;
    int length;
    previous = null;
    rate = rng.below(3);
    length = BMCD_UNIT_TICKS * cfg.l_ts / (2 << rate) - cfg.header_symbols - 8;
    if (length > BMCD_MAX_BURST) length = BMCD_MAX_BURST;
    if (length < 1) $fatal(1, "L_TS %0d leaves no data symbol at rate %0d", cfg.l_ts, rate);
    for (int time_slot = from_ts; time_slot <= last_ts(); time_slot++)
    previous = add_burst(slot, time_slot, BMCD_TYPE_DATA, rate, length,
                         (previous == null) ? -1 : previous.terminal);
  endfunction

  // Old and new rates for each directed slot
  function void plan_pairs(bit with_guard);
    int rates[6][2] = '{'{0, 1}, '{0, 2}, '{1, 0}, '{1, 2}, '{2, 0}, '{2, 1}};
    bmcd_post_rate_pair pair;
    int slot;
    int kind;
    int time_slot;
    longint start;
    for (int lane = 0; lane < 2; lane++)
    for (int i = 0; i < 6; i++) begin
      slot = 32 * lane + 5 * i + 2;
      kind = (lane == 0) ? BMCD_TYPE_DATA : BMCD_TYPE_ACQ;
      pair = new();
      pair.old_burst = add_burst(slot, first_ts + 1, kind, rates[i][0], capacity(rates[i][0]));
      time_slot = first_ts + 2;
      pair.guard = rate_guard(kind, rates[i][0], BMCD_TYPE_DATA, rates[i][1]);
      if (with_guard) begin
        start = longint'(BMCD_UNIT_TICKS) * cfg.l_ts * time_slot;
        while (start - pair.old_burst.last_symbol() < pair.guard) begin
          time_slot++;
          start = longint'(BMCD_UNIT_TICKS) * cfg.l_ts * time_slot;
        end
      end
      pair.new_burst =
          add_burst(slot, time_slot, BMCD_TYPE_DATA, rates[i][1], capacity(rates[i][1]));
      pair.gap = pair.new_burst.start - pair.old_burst.last_symbol();
      pairs.push_back(pair);
    end
  endfunction

  // Erasure-only descriptor of an uncorrectable plan entry, whose other fields are noise
  function bmcd_post_burst plan_error_entry(int slot, int time_slot);
    int kind;
    int rate;
    int length;
    kind   = rng.below(4);
    rate   = rng.below(4);
    length = rng.range(1, BMCD_MAX_BURST);
    return make_burst(
        slot,
        time_slot,
        kind,
        rate,
        length,
        -1,
        (1 << BMCD_FLAG_PLAN_ERROR) | (1 << BMCD_FLAG_ERASE)
    );
  endfunction

  // Lane 0 slots open at rate code 0 in every time slot but the erased one, so the lane sends a
  // beat in every cycle of its blocks, and one lane 0 slot forced off with a single burst that
  // expires when the unit holding its start arrives
  function void plan_erasure_queue(int hold_count);
    int erased_ts;
    int slot;
    expiry_ts = first_ts + 3;
    erased_ts = expiry_ts + 1;
    for (int s = 0; s < EXPIRY_SLOT; s++)
    for (int time_slot = first_ts + 1; time_slot <= last_ts(); time_slot++)
    if (time_slot != erased_ts) void'(add_burst(s, time_slot, BMCD_TYPE_DATA, 0, capacity(0)));
    expiry_burst = make_burst(EXPIRY_SLOT, expiry_ts, BMCD_TYPE_DATA, 0, capacity(0));
    issue_list[expiry_ts].push_back(expiry_burst);

    // Lane 1 entries of the erased time slot and the next, then the whole lane 0 issue
    hold_list.delete();
    erased_list.delete();
    for (int i = 0; i < hold_count; i++) begin
      slot = POST_LANE_SLOTS + i % POST_LANE_SLOTS;
      hold_list.push_back(plan_error_entry(slot, erased_ts + i / POST_LANE_SLOTS));
    end
    for (int s = 0; s < POST_LANE_SLOTS; s++) erased_list.push_back(plan_error_entry(s, erased_ts));
  endfunction

  // Erasures to lane 0 while it sends nothing else, with lane 1 carrying traffic. Neighbouring
  // offsets one cycle apart make the second entry wait for the first.
  function void plan_erasure_idle();
    int time_slot;
    time_slot = first_ts + 2;
    for (int s = POST_LANE_SLOTS; s < BMCD_SLOTS; s++)
    plan_slot(s, cfg.empty_pct, -1, first_ts + 1);
    erased_list.delete();
    erasure_offsets = '{20, 21, 22, 60, 100, 161, 230, 300};
    foreach (erasure_offsets[i])
    erased_list.push_back(plan_error_entry(rng.below(POST_LANE_SLOTS), last_ts() + 2));
    erasure_unit = longint'(cfg.l_ts) * time_slot + 4;
  endfunction

  // Erasures to lane 0 while every lane 0 slot is open at rate code 0, issued from the unit start
  // so that they reach the queue while the lane sends the beats of the unit before
  function void plan_erasure_busy();
    int time_slot;
    time_slot = first_ts + 3;
    for (int s = 0; s < POST_LANE_SLOTS; s++)
    for (int t = first_ts + 1; t <= last_ts(); t++)
    void'(add_burst(s, t, BMCD_TYPE_DATA, 0, capacity(0)));
    erased_list.delete();
    erasure_offsets = '{60, 61, 120, 180, 200, 240};
    foreach (erasure_offsets[i])
    erased_list.push_back(plan_error_entry(rng.below(POST_LANE_SLOTS), last_ts() + 2));
    erasure_unit = longint'(cfg.l_ts) * time_slot + cfg.l_ts / 2;
  endfunction

  // Units of a burst's switch, start and marker
  function longint switch_unit(bmcd_post_burst burst);
    return (burst.start - open_ticks(burst.kind, burst.effective_rate())) / BMCD_UNIT_TICKS;
  endfunction

  function longint start_unit(bmcd_post_burst burst);
    return burst.start / BMCD_UNIT_TICKS;
  endfunction

  function longint marker_unit(bmcd_post_burst burst);
    return (burst.start + chain_delay(burst.effective_rate()) -
            marker_lead(burst.kind) * burst.symbol_ticks()) / BMCD_UNIT_TICKS;
  endfunction

  // Burst outside the plan's accounting, enabled for a span of units only
  function bmcd_post_burst add_forced(int slot, int time_slot, int kind, int rate, longint first,
                                      longint last, longint erase_unit);
    bmcd_post_burst burst;
    burst = make_burst(slot, time_slot, kind, rate, capacity(rate));
    issue_list[time_slot].push_back(burst);
    for (longint unit = first; unit <= last; unit++) begin
      if (!enables.exists(unit)) enables[unit] = '0;
      enables[unit][slot] = 1'b1;
    end
    forced_list.push_back(burst);
    forced_units.push_back(erase_unit);
    return burst;
  endfunction

  // Random traffic in the other slots. Slot 31 gets a data burst forced off from the unit after its
  // switch, and slot 63 a synchronization burst forced off from the unit after its start, before
  // its marker. Being last in their lanes, their erase blocks delay no other block. Slot 30 gets a
  // data burst forced off from the unit after its switch to the one before its start, with no
  // later block of the lane in those units.
  function void plan_forced();
    bmcd_post_burst burst;
    longint first;
    longint last;
    forced_list.delete();
    forced_units.delete();
    released_list.delete();
    for (int s = 0; s < BMCD_SLOTS; s++)
    if (s < POST_LANE_SLOTS - 2 || (s >= POST_LANE_SLOTS && s != BMCD_SLOTS - 1))
      plan_slot(s, cfg.empty_pct, -1, first_ts + 1);

    burst = make_burst(POST_LANE_SLOTS - 1, first_ts + 1, BMCD_TYPE_DATA, 0, 1);
    first = switch_unit(burst);
    void'(add_forced(
        POST_LANE_SLOTS - 1, first_ts + 1, BMCD_TYPE_DATA, 0, first, first, start_unit(burst)
    ));

    burst = make_burst(BMCD_SLOTS - 1, first_ts + 1, BMCD_TYPE_SYNC, 2, 1);
    first = switch_unit(burst);
    last  = start_unit(burst);
    void'(add_forced(BMCD_SLOTS - 1, first_ts + 1, BMCD_TYPE_SYNC, 2, first, last, last + 1));

    burst = add_burst(POST_LANE_SLOTS - 2, first_ts + 3, BMCD_TYPE_DATA, 0, capacity(0));
    for (longint unit = switch_unit(burst) + 1; unit < start_unit(burst); unit++)
    enables[unit][POST_LANE_SLOTS-2] = 1'b0;
    released_list.push_back(burst);
  endfunction

  function bit is_pair_slot(int slot);
    foreach (pairs[i]) if (pairs[i].old_burst.slot == slot) return 1;
    return 0;
  endfunction

  function void plan(int frame_origin, int first_ts);
    bit used[BMCD_SLOTS];
    longint last_unit;
    this.frame_origin = frame_origin;
    this.first_ts = first_ts;
    first_tick = longint'(BMCD_UNIT_TICKS) * (cfg.l_ts * first_ts + BMCD_ISSUE_OFFSET);
    bursts.delete();
    issue_list.delete();
    pairs.delete();
    enables.delete();

    case (cfg.mode)
      "rate":
      for (int s = 0; s < BMCD_SLOTS; s++) plan_slot(s, cfg.empty_pct, cfg.rate, first_ts + 1);
      "idle": begin
        foreach (used[s]) used[s] = rng.percent(50);
        for (int s = 0; s < BMCD_SLOTS; s++)
        if (used[s]) plan_slot(s, cfg.empty_pct, -1, first_ts + 1);

        // Software overrides open idle slots that have no burst
        for (
            longint unit = first_tick / 8;
            unit < first_tick / 8 + cfg.frames * cfg.n_ts * cfg.l_ts;
            unit++
        )
        if (rng.percent(30)) begin
          if (!enables.exists(unit)) enables[unit] = '0;
          enables[unit][rng.below(BMCD_SLOTS)] = 1'b1;
        end
      end
      "guard", "noguard": begin
        plan_pairs(cfg.mode == "guard");
        for (int s = 0; s < BMCD_SLOTS; s++)
        if (!is_pair_slot(s)) plan_slot(s, cfg.empty_pct, -1, first_ts + 1);
      end
      "preamble": for (int s = 0; s < BMCD_SLOTS; s++) plan_headed_slot(s, first_ts + 1);
      "equeue": plan_erasure_queue(HOLD_COUNT);
      "eidle": plan_erasure_idle();
      "ebusy": plan_erasure_busy();
      "forced": plan_forced();
      default: for (int s = 0; s < BMCD_SLOTS; s++) plan_slot(s, cfg.empty_pct, -1, first_ts + 1);
    endcase

    // Stop at a unit start after the last enabled block
    last_unit = first_tick / 8 + cfg.frames * cfg.n_ts * cfg.l_ts;
    foreach (enables[unit]) if (unit + 2 > last_unit) last_unit = unit + 2;
    end_tick = last_unit * 8;
    $display("INFO plan: %0d bursts from frame %0d time slot %0d, stream ticks %0d to %0d",
             bursts.size(), frame_origin, first_ts, first_tick, end_tick);
  endfunction

  // On-time samples whose filter inputs reach the unit of the next burst's switch, where the
  // NCO already runs with the next terminal's word
  function int switched_on_time(output int total);
    bmcd_post_burst slot_list[BMCD_SLOTS][$];
    bmcd_post_burst old_burst;
    bmcd_post_burst new_burst;
    longint switch_unit_start;
    int count;
    count = 0;
    total = 0;
    foreach (bursts[i]) slot_list[bursts[i].slot].push_back(bursts[i]);
    foreach (slot_list[s])
    for (int i = 0; i + 1 < slot_list[s].size(); i++) begin
      old_burst = slot_list[s][i];
      new_burst = slot_list[s][i+1];
      if (new_burst.start < old_burst.start) continue;
      switch_unit_start = new_burst.start - (marker_lead(new_burst.kind) * new_burst.symbol_ticks()
                                             + chain_delay(new_burst.effective_rate()) - 24);
      switch_unit_start = switch_unit_start - switch_unit_start % BMCD_UNIT_TICKS;
      total += old_burst.span();
      for (int j = 0; j < old_burst.span(); j++)
      if (old_burst.start + longint'(j) * old_burst.symbol_ticks() + chain_delay(
              old_burst.effective_rate()
          ) >= switch_unit_start)
        count++;
    end
    return count;
  endfunction

  function bit [BMCD_SLOTS-1:0] enable_of(longint unit);
    return enables.exists(unit) ? enables[unit] : '0;
  endfunction
endclass
