// Slot-path reference chain fed with the driven beam

// One beam cycle as the block saw it
typedef struct {
  longint edge_index;
  bit reset;
  bit valid;
  bit [31:0] data;
} bmcd_beam_cycle_t;

// A model record with the reset epoch it belongs to
class bmcd_model_record;
  int epoch;
  bmcd_soft_record record;

  function string key();
    return $sformatf("%0d:%0d/%0d/%0d", epoch, record.frame, record.time_slot, record.slot);
  endfunction
endclass

// Cycles from a unit's first tick_last at the beam port to post's hand-over of the unit before it
localparam int HAND_OVER_LAG = 86;

// Cycles that the drain runs the post model past the last edge, beyond every lane and expiry
localparam int DRAIN_CYCLES = 6000;

// Cycles by which the demodulator model and its lane schedules stay behind the current cycle. An
// erasure marker of post can reach the chain as late as two cycles before it leaves.
localparam int SETTLE_LAG = 512;

// Cycles around a hand-over in which a write of SLOT_FORCE_ON or SLOT_FORCE_OFF could be seen or
// not, one cycle of the register, one of slot_enable and one of margin each way
localparam int FORCE_GUARD = 2;

// Cycles from an issue point to the read and to the descriptor of the issue's first entry
localparam int ISSUE_FIRST_READ = 2;
localparam int ISSUE_LEAD = 6;

// Cycles from an issue read to its answer
localparam int ISSUE_READ_LATENCY = 3;

// Cycles from an erased entry's read to the next read of the erasure run
localparam int RUN_SPACING = 8;

// Cycles from the newest sample of the first tick that uses a coefficient write to the write's
// PREADY
localparam int COEF_WRITE_LEAD = 8;

class bmcd_chain;
  bmcd_schedule schedule;
  bmcd_in_model front;
  bmcd_pfb_model pfb;
  bmcd_fft_model fft;
  bmcd_post_model post;
  bmcd_vv_model vv;
  bmcd_pre_model pre;
  bmcd_soft_model packer;
  bmcd_post_unit unit;
  // SLOT_FORCE_ON and SLOT_FORCE_OFF writes by register word (on low, on high, off low, off high)
  // with the edge that ends each access, and the words in force at the last hand-over
  longint force_edge[$];
  int force_word[$];
  bit [31:0] force_value[$];
  bit [31:0] forces[4];
  // Set by tests that place force writes on the hand-over boundary on purpose
  bit exact_forces;
  // Terminal and slot phase words written over APB, with the edge that ends each access
  longint term_edge[$];
  int term_number[$];
  int term_word[$];
  longint phase_edge[$];
  int phase_slot[$];
  int phase_word[$];
  int errors;
  // Units that a lane took after its arrival because it was busy, and units replaced unprocessed,
  // as the post model counts them
  int lane_waits;
  int lane_skips;
  int last_position;
  bit unit_open;
  // Complete units waiting for their hand-over edge, with their first beam cycle
  bmcd_post_unit ready[$];
  longint ready_edge[$];
  longint ready_cycle[$];
  longint last_arrival;
  longint last_tick_edge;
  // Last time slot whose issue began, normal or erased
  int issued_frame;
  int issued_slot;
  // Issue in progress: plan, frame number, time slot, issue point, erased or not
  bmcd_plan_bank last_plan;
  int last_number;
  int last_slot;
  longint last_point;
  bit last_erased;
  // Descriptors on their way to the slot store of post
  longint store_cycle[$];
  longint present_cycle[$];
  bit [BMCD_DESC_W-1:0] store_desc[$];
  // Enable intervals of the bursts issued, in beam cycles, and the unit start of the open unit
  longint enable_first[BMCD_SLOTS][$];
  longint enable_last[BMCD_SLOTS][$];
  longint unit_cycle;
  // Erasure run: cycle of its next read, and cycle in which its last read is answered
  longint run_next_read;
  longint run_end;
  // First active cycle of the current run
  longint run_start;
  // Entries issued by an erasure run, keyed as the scoreboard keys records
  bit run_keys[string];
  int run_erasures;
  // Place of the next entry in the run's read order, and the places and reads of the erasures
  // whose answers make plan drop the reads behind them
  int run_position;
  int run_emit_positions[$];
  longint run_emit_reads[$];
  // Run reads that plan dropped, and those of them that found an upset
  int dropped_reads;
  int dropped_upset_reads;
  bmcd_frame frame;
  int frame_index;
  int epoch;
  bit in_reset;
  bmcd_beam_cycle_t queue[$];
  int lag;
  mailbox #(bmcd_model_record) records;
  // Demodulator beats on their way to the packer in the order of their input cycle in soft,
  // lane 0 first, the cycle up to which the packer has taken them, and beats that came later
  bmcd_vv_beat soft_waiting[$];
  longint soft_done;
  int soft_behind;
  int prototype[BMCD_PROTO_TAPS/2];
  int half_window;
  int llr_scale;
  int esn0_threshold;
  int sat_threshold;
  longint ticks;
  longint descriptors;
  bit coef_error_mark;
  // Coefficient writes waiting for the first tick that uses them
  longint coef_edge[$];
  int coef_row[$];
  int coef_tap[$];
  int coef_value[$];
  bit coef_inject[$];
  // Codewords that read as uncorrectable, and those under repair with the taps written so far
  bit coef_broken[BMCD_COEF_ROWS][BMCD_BRANCH_TAPS/4];
  bit coef_repairing[BMCD_COEF_ROWS][BMCD_BRANCH_TAPS/4];
  bit [3:0] coef_written[BMCD_COEF_ROWS][BMCD_BRANCH_TAPS/4];
  bmcd_monitor_path monitors;
  longint now;
  // Upsets of the stored banks, and the entries that issue read as uncorrectable
  bmcd_plan_upsets upsets;
  mailbox #(bmcd_plan_error_notice) plan_errors;

  function new(bmcd_schedule schedule, int lag, int half_window, int llr_scale,
               int esn0_threshold, int sat_threshold);
    this.schedule = schedule;
    this.lag = lag;
    this.half_window = half_window;
    this.llr_scale = llr_scale;
    this.esn0_threshold = esn0_threshold;
    this.sat_threshold = sat_threshold;
    records = new();
    plan_errors = new();
    upsets = null;
    front = new();
    pfb = new();
    fft = new();
    post = new(BMCD_UNIT_TICKS, BUILD_A ? 4 : 8, BUILD_A ? PREAMBLE_HEADER : 0);
    post.exact_erasures = 1;
    vv = new(half_window);
    if (!BUILD_A) vv.timing = new();
    pre = new();
    if (BUILD_A) pre.timing = new();
    packer = new(llr_scale, esn0_threshold, sat_threshold);
    foreach (prototype[i]) prototype[i] = 0;
    ticks = 0;
    descriptors = 0;
    epoch = 0;
    in_reset = 0;
    coef_error_mark = 0;
    foreach (coef_broken[r, c]) begin
      coef_broken[r][c] = 0;
      coef_repairing[r][c] = 0;
      coef_written[r][c] = '0;
    end
    monitors = null;
    now = 0;
    run_erasures = 0;
    dropped_reads = 0;
    dropped_upset_reads = 0;
    soft_behind = 0;
    errors = 0;
    exact_forces = 0;
    lane_waits = 0;
    lane_skips = 0;
    reset_state();
  endfunction

  // Register reset values of bmcd_in
  function void reset_state();
    front.reset();
    front.dc_enable = 1;
    front.dc_shift = 18;
    front.gain = 4096;
    front.sat_threshold = 8;
    pfb.reset();
    post.reset();
    vv.reset();
    pre.reset();
    packer.reset();
    soft_waiting.delete();
    soft_done = -1;
    unit = new();
    unit.slot_enable = '1;
    unit_open = 0;
    forces = '{0, 0, 0, 0};
    last_position = -1;
    ready.delete();
    ready_edge.delete();
    ready_cycle.delete();
    last_arrival = -1;
    last_tick_edge = -1;
    issued_frame = -1;
    issued_slot = -1;
    last_plan = null;
    last_number = -1;
    last_slot = -1;
    last_point = -1;
    last_erased = 0;
    store_cycle.delete();
    present_cycle.delete();
    store_desc.delete();
    run_next_read = -1;
    run_end = -1;
    run_position = 0;
    run_emit_positions.delete();
    run_emit_reads.delete();
    foreach (enable_first[s]) begin
      enable_first[s].delete();
      enable_last[s].delete();
    end
    unit_cycle = -1;
    frame = null;
    frame_index = -1;
  endfunction

  // Symbols a burst's decisions run past its planned data, the header counted in build A
  function int decision_lag();
    return BUILD_A ? PREAMBLE_HEADER + 15 : half_window;
  endfunction

  function void load_prototype(int h[BMCD_PROTO_TAPS/2]);
    prototype = h;
    foreach (h[i]) pfb.coef[i] = h[i];
    pfb.load_rows();
  endfunction

  // APB write of tap k of a row whose PREADY came in cycle completed. Ticks whose newest sample
  // is at the beam port from cycle completed - 8 on use it.
  function void write_coefficient(int row, int k, int value, bit inject, longint completed);
    coef_edge.push_back(completed - COEF_WRITE_LEAD);
    coef_row.push_back(row);
    coef_tap.push_back(k);
    coef_value.push_back(value);
    coef_inject.push_back(inject);
  endfunction

  // Apply the coefficient writes due by this edge. A write into an uncorrectable codeword merges
  // into zeros and starts its repair, which ends once all four taps have been written.
  function void apply_coefficients(longint edge_index);
    int row;
    int k;
    int codeword;
    int value;
    bit inject;
    while (coef_edge.size() > 0 && coef_edge[0] <= edge_index) begin
      void'(coef_edge.pop_front());
      row = coef_row.pop_front();
      k = coef_tap.pop_front();
      value = coef_value.pop_front();
      inject = coef_inject.pop_front();
      codeword = k / 4;
      if (coef_broken[row][codeword]) begin
        coef_repairing[row][codeword] = 1;
        coef_written[row][codeword] = '0;
      end
      pfb.rows[row][k] = value;
      coef_written[row][codeword][k%4] = 1'b1;
      if (coef_written[row][codeword] == 4'hF) coef_repairing[row][codeword] = 0;

      // Both inverted bits leave the codeword uncorrectable, read as zeros
      coef_broken[row][codeword] = inject;
      if (inject) for (int i = 4 * codeword; i < 4 * codeword + 4; i++) pfb.rows[row][i] = 0;
      coef_error_mark = 0;
      foreach (coef_broken[r, c])
        if (coef_broken[r][c] || coef_repairing[r][c]) coef_error_mark = 1;
    end
  endfunction

  function void push(bmcd_beam_cycle_t cycle);
    queue.push_back(cycle);
    while (queue.size() > lag) step(queue.pop_front());
  endfunction

  function void drain();
    bmcd_post_unit handed;
    while (queue.size() > 0) step(queue.pop_front());
    while (ready.size() > 0) begin
      handed = ready.pop_front();
      enable_unit(handed, ready_cycle.pop_front(), ready_edge.pop_front());
      post.add_unit(handed);
      last_arrival = handed.arrival;
    end
    if (unit_open && last_position == BMCD_UNIT_TICKS - 1) begin
      unit.arrival = (last_arrival >= now) ? last_arrival + 1 : now;
      post.add_unit(unit);
    end
    unit_open = 0;

    // Run the lanes cycle by cycle, so that every beat goes out with its own hand-over
    for (longint c = now + 1; c <= now + DRAIN_CYCLES; c++) run_post(c, 0);
    run_post(now + DRAIN_CYCLES, 1);
    settle(longint'(1) << 60, 1);
    if (monitors != null) monitors.advance(longint'(1) << 60);
    if (post.markers_skipped != 0) begin
      $display("ERROR: chain: %0d opening markers fell in blocks that the lanes skip",
               post.markers_skipped);
      errors++;
    end
    $display("MEASURE lane_waits %0d lane_skips %0d", lane_waits, lane_skips);
    $display("MEASURE soft_beats_behind %0d soft_tests_unseen %0d soft_dropped %0d drops_undecided %0d",
             soft_behind, packer.unseen, packer.stat_dropped, packer.drops_undecided);
    if (vv.timing != null) begin
      $display("MEASURE silence_tokens_entered %0d dropped %0d", vv.timing.tokens_entered(),
               vv.timing.tokens_dropped());
      demod_counts(vv.timing.delivered, vv.timing.untimed, vv.timing.cut, vv.timing.late_inputs);
    end
    if (pre.timing != null) begin
      $display("MEASURE silence_tokens_entered %0d dropped %0d", pre.timing.tokens_entered(),
               pre.timing.tokens_dropped());
      demod_counts(pre.timing.delivered, pre.timing.untimed, pre.timing.cut,
                   pre.timing.late_inputs);
    end
  endfunction

  // Every demodulator beat must have its leave cycle, except those that a reset stopped
  function void demod_counts(int delivered, int untimed, int cut, int late_inputs);
    $display("MEASURE demod_beats_timed %0d untimed %0d cut_by_reset %0d late_inputs %0d",
             delivered - untimed, untimed, cut, late_inputs);
    if (untimed > 0) begin
      $display("ERROR: chain: %0d demodulator beats without a leave cycle", untimed);
      errors++;
    end
    if (late_inputs > 0) begin
      $display("ERROR: chain: %0d post beats reached the demodulator model after their cycle",
               late_inputs);
      errors++;
    end
  endfunction

  // Run the demodulator model up to a cycle before which every lane input is known, and pass
  // on the beats whose leave cycles its lane schedules have given. At a reset, or at the end,
  // the beats not sent before the limit are dropped.
  function void settle(longint limit, bit all);
    bmcd_vv_beat made[$];
    bmcd_vv_beat timed[$];
    if (pre.timing != null) begin
      pre.run(limit, made);
      hold(made);
      pre.timing.timed_beats(timed, all);
      deliver(timed);
      pass_soft(all ? longint'(1) << 60 : pre.timing.floor(limit));
      return;
    end
    if (vv.timing == null) return;
    vv.run(limit, made);
    hold(made);
    vv.timing.timed_beats(timed, all);
    deliver(timed);
    if (all) pass_soft(longint'(1) << 60);
    else pass_soft(vv.open_floor(vv.timing.floor(limit)));
  endfunction

  // Demodulator beats go to the packer once their input cycles in soft are known
  function void hold(ref bmcd_vv_beat demod[$]);
    if (pre.timing != null) foreach (demod[d]) pre.timing.hold(demod[d]);
    else if (vv.timing == null) deliver(demod);
    else foreach (demod[d]) vv.timing.hold(demod[d]);
  endfunction

  // Frame of the schedule that holds an edge, walking forward
  function void locate(longint edge_index);
    if (frame_index < 0) begin
      for (int i = 0; i < schedule.frames.size(); i++)
        if (schedule.frames[i].epoch == epoch) begin
          frame_index = i;
          break;
        end
      if (frame_index < 0) return;
    end
    while (frame_index + 1 < schedule.frames.size() &&
           schedule.frames[frame_index+1].epoch == epoch &&
           schedule.frames[frame_index+1].start <= edge_index)
      frame_index++;
    frame = schedule.frames[frame_index];
    if (frame.epoch != epoch || frame.start > edge_index) frame = null;
  endfunction

  function bit [BMCD_DESC_W-1:0] descriptor(bmcd_plan_bank plan, int frame_number, int t, int s,
                                            int flags);
    return entry_descriptor(plan.entry[t][s], plan, frame_number, t, s, flags);
  endfunction

  // Descriptor of an entry word as read, which for a plan error holds the raw data bits
  function bit [BMCD_DESC_W-1:0] entry_descriptor(bit [31:0] e, bmcd_plan_bank plan,
                                                  int frame_number, int t, int s, int flags);
    return bmcd_desc_fields::pack(bmcd_entry::kind(e), bmcd_entry::rate(e),
                                  bmcd_entry::modulation(e), bmcd_entry::length(e),
                                  bmcd_entry::terminal(e), s, t, frame_number % 256,
                                  BMCD_UNIT_TICKS * plan.l_ts * t, flags);
  endfunction

  static function string entry_key(int epoch, int frame_number, int t, int s);
    return $sformatf("%0d:%0d/%0d/%0d", epoch, frame_number, t, s);
  endfunction

  // Physical bank that issue reads for a frame's entries
  function int bank_of(int frame_number);
    foreach (schedule.frames[i])
      if (schedule.frames[i].epoch == epoch && schedule.frames[i].number == frame_number)
        return schedule.frames[i].bank;
    if (frame != null && frame_number == frame.number + 1) return frame.bank ^ frame.next_swap;
    $fatal(1, "chain: no bank known for frame %0d", frame_number);
    return 0;
  endfunction

  // Issue read of an entry as the SECDED decoder leaves it. An uncorrectable read gives the raw
  // data bits, and the scoreboard hears of every read whose word differs from the entry.
  function bmcd_entry_read_e read_entry(bmcd_plan_bank plan, int frame_number, int t, int s,
                                        longint read, output bit [31:0] word);
    bmcd_plan_error_notice notice;
    bmcd_entry_read_e outcome;
    word = plan.entry[t][s];
    if (upsets == null || !upsets.any(epoch)) return ENTRY_CLEAN;
    outcome = upsets.read(epoch, bank_of(frame_number), 64 * t + s, read, plan.entry[t][s], word);
    if (outcome != ENTRY_UNCORRECTABLE && word == plan.entry[t][s]) return outcome;
    notice = new();
    notice.uncorrectable = outcome == ENTRY_UNCORRECTABLE;
    notice.epoch = epoch;
    notice.frame_number = frame_number;
    notice.time_slot = t;
    notice.slot = s;
    notice.word = word;
    notice.read_edge = read;
    void'(plan_errors.try_put(notice));
    return outcome;
  endfunction

  // Run read whose answer plan drops. The memory still decodes it, so it counts and captures.
  function void drop_read(bmcd_plan_bank plan, int frame_number, int t, int s, longint read);
    bit [31:0] word;
    dropped_reads++;
    if (upsets == null || !upsets.any(epoch)) return;
    if (upsets.read(epoch, bank_of(frame_number), 64 * t + s, read, plan.entry[t][s], word) !=
        ENTRY_CLEAN)
      dropped_upset_reads++;
  endfunction

  // Whether an entry was issued by an erasure run
  function bit run_erased(int epoch, int frame_number, int t, int s);
    return run_keys.exists(entry_key(epoch, frame_number, t, s));
  endfunction

  // Enable interval of an entry in ticks around its start b, from b - lead to b + reach
  static function void enable_ticks(bit [31:0] e, output int lead, output int reach);
    int rate;
    int span;
    int close;
    rate = (bmcd_entry::rate(e) > 2) ? 2 : bmcd_entry::rate(e);
    span = bmcd_entry::length(e);
    if (BUILD_A && bmcd_entry::kind(e) == BMCD_TYPE_DATA) span += PREAMBLE_HEADER;
    span = span << (rate + 1);
    case (bmcd_entry::kind(e))
      BMCD_TYPE_SYNC: close = MARGIN_CLOSE_SYNC[rate];
      BMCD_TYPE_ACQ: close = MARGIN_CLOSE_ACQ[rate];
      default: close = MARGIN_CLOSE_DATA[rate];
    endcase
    lead = MARGIN_OPEN[rate];
    reach = span - 1 + close;
  endfunction

  // Enable interval of a burst that starts at a beam cycle, from the block holding tick
  // b - open to the block holding tick e - 1 + close
  function void add_interval(bit [31:0] e, int s, longint burst_cycle);
    int lead;
    int reach;
    enable_ticks(e, lead, reach);
    enable_first[s].push_back(burst_cycle - BMCD_TICK_CYCLES * lead);
    enable_last[s].push_back(burst_cycle + BMCD_TICK_CYCLES * longint'(reach));
  endfunction

  // Slots whose intervals hold a unit starting at a beam cycle, dropping intervals that ended
  function bit [BMCD_SLOTS-1:0] plan_enable(longint first_cycle);
    bit [BMCD_SLOTS-1:0] enable;
    enable = '0;
    foreach (enable_first[s]) begin
      while (enable_last[s].size() > 0 && enable_last[s][0] < first_cycle - BMCD_UNIT_CYCLES) begin
        void'(enable_first[s].pop_front());
        void'(enable_last[s].pop_front());
      end
      foreach (enable_first[s][i])
        if (enable_first[s][i] < first_cycle + BMCD_UNIT_CYCLES && enable_last[s][i] >= first_cycle)
          enable[s] = 1;
    end
    return enable;
  endfunction

  // Normal issue of a time slot, one read per cycle in slot order from the issue point
  function void issue(bmcd_plan_bank plan, int frame_number, int t, longint point,
                      longint slot_cycle);
    longint present;
    bit [31:0] word;
    run_emit_positions.delete();
    run_emit_reads.delete();
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      present = point + ISSUE_LEAD + s;

      // An uncorrectable entry gives an erasure whatever its type, and no enable interval
      if (read_entry(plan, frame_number, t, s, point + ISSUE_FIRST_READ + s, word) ==
          ENTRY_UNCORRECTABLE) begin
        present_cycle.push_back(present);
        store_cycle.push_back(present + BMCD_TERM_LATENCY + 1);
        store_desc.push_back(entry_descriptor(word, plan, frame_number, t, s,
                                              (1 << BMCD_FLAG_PLAN_ERROR) | (1 << BMCD_FLAG_ERASE)));
        descriptors++;
        continue;
      end
      if (bmcd_entry::kind(word) == BMCD_TYPE_EMPTY) continue;
      add_interval(word, s, slot_cycle);
      present_cycle.push_back(present);
      store_cycle.push_back(present + BMCD_TERM_LATENCY + 1);
      store_desc.push_back(entry_descriptor(word, plan, frame_number, t, s, 0));
      descriptors++;
    end
    issued_frame = frame_number;
    issued_slot = t;
    last_plan = plan;
    last_number = frame_number;
    last_slot = t;
    last_point = point;
    last_erased = 0;
  endfunction

  // Entries first to 63 of a time slot join the erasure run. The run reads one entry per
  // cycle and waits RUN_SPACING cycles after every entry that it erases. Plan drops the reads
  // of the three cycles after such an entry's read and makes them again after the wait. A
  // dropped read still reaches the memory if its entry had joined the run by then.
  function void run_append(bmcd_plan_bank plan, int frame_number, int t, int first,
                           longint earliest);
    longint read;
    longint dropped;
    bit [31:0] word;
    bit broken;
    read = (run_next_read > earliest) ? run_next_read : earliest;
    for (int s = first; s < BMCD_SLOTS; s++) begin
      while (run_emit_positions.size() > 0 && run_emit_positions[0] < run_position - 3) begin
        void'(run_emit_positions.pop_front());
        void'(run_emit_reads.pop_front());
      end
      foreach (run_emit_positions[i]) begin
        dropped = run_emit_reads[i] + (run_position - run_emit_positions[i]);
        if (dropped >= earliest) drop_read(plan, frame_number, t, s, dropped);
      end
      run_position++;

      run_end = read + ISSUE_READ_LATENCY;
      broken = read_entry(plan, frame_number, t, s, read, word) == ENTRY_UNCORRECTABLE;
      if (!broken && bmcd_entry::kind(word) == BMCD_TYPE_EMPTY) begin
        read++;
        continue;
      end
      post.add_store(entry_descriptor(word, plan, frame_number, t, s,
                                      (int'(broken) << BMCD_FLAG_PLAN_ERROR) |
                                          (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE)),
                     read + ISSUE_LEAD - ISSUE_FIRST_READ + BMCD_TERM_LATENCY + 1);
      descriptors++;
      run_erasures++;
      run_keys[entry_key(epoch, frame_number, t, s)] = 1;
      run_emit_positions.push_back(run_position - 1);
      run_emit_reads.push_back(read);
      read += RUN_SPACING;
    end
    run_next_read = read;
    if (monitors != null) monitors.erasure_run(run_start, run_end);
    issued_frame = frame_number;
    issued_slot = t;
    last_plan = plan;
    last_number = frame_number;
    last_slot = t;
    last_erased = 1;
  endfunction

  // Issue point of a time slot, which joins the erasure run while its last read is unanswered
  function void issue_point(bmcd_plan_bank plan, int frame_number, int t, longint point,
                           longint slot_cycle);
    if (point + 1 <= run_end) run_append(plan, frame_number, t, 0, point + 1);
    else issue(plan, frame_number, t, point, slot_cycle);
  endfunction

  // Re-lock pulse: flush marks in post, then the erasure run
  function void relock(bmcd_frame cut, longint edge_index);
    int first;
    post.add_relock(edge_index);
    if (monitors != null) monitors.relock(edge_index);

    // Post erases the descriptors presented before the pulse at their store, and the run takes
    // over from the first entry not yet presented
    store_cycle.delete();
    present_cycle.delete();
    store_desc.delete();

    // A re-lock clears every enable interval
    foreach (enable_first[s]) begin
      enable_first[s].delete();
      enable_last[s].delete();
    end
    if (cut == null) return;

    // A re-lock during a run extends it. An issue in progress goes on reading without a break,
    // and its entries from the one presented in the pulse cycle on belong to the run.
    if (edge_index > run_end) begin
      run_start = edge_index;
      run_next_read = edge_index;
      run_emit_positions.delete();
      run_emit_reads.delete();
    end
    if (last_plan != null && !last_erased) begin
      first = (edge_index - last_point - ISSUE_LEAD > BMCD_SLOTS) ? BMCD_SLOTS :
          (edge_index < last_point + ISSUE_LEAD) ? 0 : int'(edge_index - last_point - ISSUE_LEAD);
      if (first < BMCD_SLOTS) begin
        // The run makes these reads again, in the same cycles as far as the issue got
        if (upsets != null)
          for (int s = first; s < BMCD_SLOTS; s++) upsets.forget(last_point + ISSUE_FIRST_READ + s);
        run_next_read = last_point + ISSUE_FIRST_READ + first;
        run_append(last_plan, last_number, last_slot, first, run_next_read);
      end
    end
    if (issued_frame != cut.number) return;
    for (int t = issued_slot + 1; t < cut.plan.n_ts; t++)
      run_append(cut.plan, cut.number, t, 0, edge_index);
    run_append(frame.plan, frame.number, 0, 0, edge_index);
  endfunction

  // Demodulator beats wait for the packer in the order in which soft takes them
  function void deliver(bmcd_vv_beat demod[$]);
    int at;
    foreach (demod[d]) begin
      if (demod[d].time_first < soft_done) soft_behind++;
      at = soft_waiting.size();
      while (at > 0 && (soft_waiting[at-1].time_first > demod[d].time_first ||
                        (soft_waiting[at-1].time_first == demod[d].time_first &&
                         soft_waiting[at-1].slot / 32 > demod[d].slot / 32)))
        at--;
      soft_waiting.insert(at, demod[d]);
    end
    if (vv.timing == null && pre.timing == null) pass_soft(longint'(1) << 60);
  endfunction

  // Beats at soft's input before a cycle through the packer into labelled records
  function void pass_soft(longint horizon);
    bmcd_soft_record out[$];
    bmcd_model_record labelled;
    packer.epoch = epoch;
    while (soft_waiting.size() > 0 && soft_waiting[0].time_first < horizon)
      packer.put(soft_waiting.pop_front(), out);
    if (horizon > soft_done) soft_done = horizon;
    foreach (out[r]) begin
      labelled = new();
      labelled.epoch = epoch;
      labelled.record = out[r];
      void'(records.try_put(labelled));
    end
  endfunction

  // Write of a force register word, noted at the edge that ends the access
  function void set_force(int word, bit [31:0] value, longint edge_index);
    force_edge.push_back(edge_index);
    force_word.push_back(word);
    force_value.push_back(value);
  endfunction

  // Force words that the lanes see in a unit arriving at an edge. A write is seen when its
  // access ends two cycles before, because slot_enable registers the merged vector once.
  function void update_forces(longint arrival);
    while (force_edge.size() > 0 && force_edge[0] <= arrival + FORCE_GUARD) begin
      if (!exact_forces && force_edge[0] >= arrival - 2 - FORCE_GUARD) begin
        $display("ERROR: chain: force write at edge %0d too close to the unit arriving at %0d",
                 force_edge[0], arrival);
        errors++;
      end
      if (force_edge[0] > arrival - 2) break;
      forces[force_word.pop_front()] = force_value.pop_front();
      void'(force_edge.pop_front());
    end
  endfunction

  // Terminal word written over APB. A burst whose descriptor reaches its store in cycle S uses
  // the writes whose PREADY came by S - 3, that is by p + 8 + s.
  function void write_terminal(int number, int word, longint completed);
    term_edge.push_back(completed);
    term_number.push_back(number);
    term_word.push_back(word);
  endfunction

  function void apply_terminals(longint edge_index);
    while (term_edge.size() > 0 && term_edge[0] + 3 <= edge_index) begin
      void'(term_edge.pop_front());
      post.term_frequency[term_number.pop_front()] = term_word.pop_front();
    end
  endfunction

  // Slot phase word written over APB. A tick after PREADY must use the new word and one 1,280
  // cycles or more before it the old word. In between the block is free, and the model switches
  // at the first block whose first tick lies less than 1,280 cycles before PREADY.
  function void write_phase(int slot, int word, longint completed);
    phase_edge.push_back(completed);
    phase_slot.push_back(slot);
    phase_word.push_back(word);
  endfunction

  function void apply_phases(longint first_cycle);
    while (phase_edge.size() > 0 &&
           first_cycle + BMCD_TICK_POINT > phase_edge[0] - 4 * BMCD_UNIT_CYCLES) begin
      void'(phase_edge.pop_front());
      post.slot_phase[phase_slot.pop_front()] = phase_word.pop_front();
    end
  endfunction

  // Slot enables of a unit as the lanes sample them when it arrives. The model keeps filtering
  // every slot that is not forced off and drops the beats of the slots the lanes skip.
  function void enable_unit(bmcd_post_unit handed, longint first_cycle, longint arrival);
    bit [BMCD_SLOTS-1:0] on;
    bit [BMCD_SLOTS-1:0] off;
    update_forces(arrival);
    apply_phases(first_cycle);
    on = {forces[1], forces[0]};
    off = {forces[3], forces[2]};
    handed.lane_enable = (plan_enable(first_cycle) | on) & ~off;
    handed.slot_enable = ~off;
    handed.arrival = arrival;
  endfunction

  // Post model up to an edge, or with every erasure still queued, and its beats onwards
  function void run_post(longint edge_index, bit all);
    bmcd_post_beat beats[2][$];
    apply_terminals(all ? edge_index + 100000 : edge_index);
    post.advance(all ? edge_index + 100000 : edge_index, beats);
    lane_waits = post.lane_waits;
    lane_skips = post.lane_skips;
    for (int l = 0; l < 2; l++) if (beats[l].size() > 0) consume(l, beats[l]);
  endfunction

  // Beats of one lane through the monitors, the demodulator and the packer
  function void consume(int l, ref bmcd_post_beat beats[$]);
    bmcd_vv_beat demod[$];
    longint handed;
    handed = post.lane_handed[l];
    if (monitors != null) monitors.put_lane(l, beats, handed);
    foreach (beats[b]) begin
      // The demodulator never sees the samples of a slot that the lanes skip
      if (beats[b].skipped) continue;
      if (beats[b].leave < 0) begin
        $display("ERROR: chain: post beat without a leave cycle, %s", beats[b].describe());
        errors++;
      end
      if (BUILD_A) pre.put(beats[b], demod);
      else vv.put(beats[b], demod);
    end
    hold(demod);
    settle(now - SETTLE_LAG, 0);
  endfunction

  // Units arriving at the lanes at this edge. Post decides which lane takes each one and when.
  function void hand_over(longint edge_index);
    bmcd_post_unit handed;
    while (ready.size() > 0 && ready_edge[0] <= edge_index) begin
      handed = ready.pop_front();
      enable_unit(handed, ready_cycle.pop_front(), ready_edge.pop_front());
      post.add_unit(handed);
      last_arrival = handed.arrival;
    end
  endfunction

  function void step(bmcd_beam_cycle_t cycle);
    bmcd_in_sample conditioned;
    longint index;
    bit tick_last;
    int tick;
    int position;
    bit [BMCD_TAG_W-1:0] tag;
    int t;

    // Every reset pulse starts a new epoch, as in the schedule. Beats made before it go out
    // under the old epoch.
    if (cycle.reset) begin
      if (!in_reset) begin
        settle(cycle.edge_index, 1);
        while (force_edge.size() > 0 && force_edge[0] < cycle.edge_index) begin
          void'(force_edge.pop_front());
          void'(force_word.pop_front());
          void'(force_value.pop_front());
        end
        term_edge.delete();
        term_number.delete();
        term_word.delete();
        phase_edge.delete();
        phase_slot.delete();
        phase_word.delete();
        epoch++;
        reset_state();
        if (monitors != null) monitors.reset(cycle.edge_index);
      end
      in_reset = 1;
      return;
    end
    in_reset = 0;
    now = cycle.edge_index;
    apply_coefficients(cycle.edge_index);

    // Time base from the schedule's frames
    locate(cycle.edge_index);

    // Pass presented descriptors to post, which stores them later
    while (present_cycle.size() > 0 && present_cycle[0] < cycle.edge_index) begin
      void'(present_cycle.pop_front());
      post.add_store(store_desc.pop_front(), store_cycle.pop_front());
    end

    // Re-lock pulse two cycles after the strobe
    if (frame != null && frame.relock && cycle.edge_index == frame.start + 2)
      relock((frame_index > 0 && schedule.frames[frame_index-1].epoch == epoch) ?
                 schedule.frames[frame_index-1] : null, cycle.edge_index);
    hand_over(cycle.edge_index);
    run_post(cycle.edge_index, 0);
    if (monitors != null) monitors.advance(cycle.edge_index);

    tick_last = 0;
    tag = '0;
    tick = 0;
    if (frame != null) begin
      index = cycle.edge_index - frame.start;
      tick = int'(index / BMCD_TICK_CYCLES);
      tick_last = (index % BMCD_TICK_CYCLES) == BMCD_TICK_POINT && tick < frame.plan.frame_ticks();
      if (frame.stop >= 0 && cycle.edge_index >= frame.stop) tick_last = 0;
      // The FFT takes ticks at least one tick apart, so a re-lock can drop the new tick 0
      if (last_tick_edge >= 0 && cycle.edge_index - last_tick_edge < BMCD_TICK_CYCLES) tick_last = 0;
      tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] = 8'(frame.tag_frame());
      tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] = 18'(tick);

      // Silence count of the demodulator, which sees unit_start one cycle after the unit start
      if (index % BMCD_UNIT_CYCLES == 0 &&
          index / BMCD_UNIT_CYCLES < longint'(frame.plan.n_ts) * frame.plan.l_ts) begin
        if (BUILD_A) pre.unit_pulse(cycle.edge_index + 1);
        else vv.unit_pulse(cycle.edge_index + 1);
        settle(cycle.edge_index - SETTLE_LAG, 0);
      end

      // Issue of the next time slot one unit into each time slot
      if (index % BMCD_UNIT_CYCLES == 0 &&
          (index / BMCD_UNIT_CYCLES) % frame.plan.l_ts == ISSUE_OFFSET) begin
        t = int'(index / BMCD_UNIT_CYCLES) / frame.plan.l_ts;
        if (t < frame.plan.n_ts - 1)
          issue_point(frame.plan, frame.number, t + 1, cycle.edge_index, frame.slot_start(t + 1));
        else if (t == frame.plan.n_ts - 1) begin
          if (!frame.next_known)
            $fatal(1, "chain: commit decision of frame %0d unresolved at its cutoff", frame.number);
          issue_point(frame.next_plan, frame.number + 1, 0, cycle.edge_index, frame.expected_end());
        end
      end
    end

    conditioned = front.step(cycle.valid, cycle.data, tick_last, tag);
    pfb.push(conditioned.y_i, conditioned.y_q);
    if (!tick_last) return;

    // Channelizer tick into the corner turn
    ticks++;
    last_tick_edge = cycle.edge_index;
    pfb.tick(tick);
    fft.run(pfb.u_i, pfb.u_q);
    position = tick % BMCD_UNIT_TICKS;

    // Post hands the finished unit over once the first bins of this one arrive
    if (unit_open && position <= last_position) begin
      ready.push_back(unit);
      ready_edge.push_back(cycle.edge_index + HAND_OVER_LAG);
      ready_cycle.push_back(unit_cycle);
      unit = new();
      unit.slot_enable = '1;
      unit_open = 0;
    end
    if (!unit_open) unit_cycle = cycle.edge_index - BMCD_TICK_POINT - BMCD_TICK_CYCLES * position;
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      unit.x_re[position][s] = fft.x_re[s];
      unit.x_im[position][s] = fft.x_im[s];
    end
    unit.written[position] = 1;
    unit.tag[position] = tag;
    unit.saturated[position] = conditioned.tick_saturated;
    unit.coef_error[position] = coef_error_mark;
    unit_open = 1;
    last_position = position;
    post.set_frame_length(frame.tag_frame(), frame.plan.frame_ticks());
  endfunction
endclass
