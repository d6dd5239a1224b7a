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

// Cycles the plan's erasure run spends on every entry it erases
localparam int RUN_SPACING = 8;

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
  int last_position;
  bit unit_open;
  // Complete units waiting for their hand-over edge
  bmcd_post_unit ready[$];
  longint ready_edge[$];
  longint last_tick_edge;
  // Last time slot issued, and the end of an erasure run
  int issued_frame;
  int issued_slot;
  longint erase_end;
  bmcd_frame frame;
  int frame_index;
  int epoch;
  bit in_reset;
  bmcd_beam_cycle_t queue[$];
  int lag;
  mailbox #(bmcd_model_record) records;
  int prototype[BMCD_PROTO_TAPS/2];
  int half_window;
  int llr_scale;
  int esn0_threshold;
  int sat_threshold;
  longint ticks;
  longint descriptors;
  bit coef_error_mark;
  // Coefficient changes waiting for their edge, row -1 restores
  longint coef_edge[$];
  int coef_row[$];
  int coef_codeword[$];
  bmcd_monitor_path monitors;
  longint now;

  function new(bmcd_schedule schedule, int lag, int half_window, int llr_scale,
               int esn0_threshold, int sat_threshold);
    this.schedule = schedule;
    this.lag = lag;
    this.half_window = half_window;
    this.llr_scale = llr_scale;
    this.esn0_threshold = esn0_threshold;
    this.sat_threshold = sat_threshold;
    records = new();
    front = new();
    pfb = new();
    fft = new();
    post = new(BMCD_UNIT_TICKS, BUILD_A ? 4 : 8, BUILD_A ? PREAMBLE_HEADER : 0);
    vv = new(half_window);
    pre = new();
    packer = new(llr_scale, esn0_threshold, sat_threshold);
    foreach (prototype[i]) prototype[i] = 0;
    ticks = 0;
    descriptors = 0;
    epoch = 0;
    in_reset = 0;
    coef_error_mark = 0;
    monitors = null;
    now = 0;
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
    unit = new();
    unit.slot_enable = '1;
    unit_open = 0;
    last_position = -1;
    ready.delete();
    ready_edge.delete();
    last_tick_edge = -1;
    issued_frame = -1;
    issued_slot = -1;
    erase_end = -1;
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

  // Zero one codeword of a row, as a double-bit error does, from a beam edge on
  function void zero_codeword(int row, int codeword, longint edge_index);
    coef_edge.push_back(edge_index);
    coef_row.push_back(row);
    coef_codeword.push_back(codeword);
  endfunction

  // Rows read from the prototype again from a beam edge on
  function void restore_rows(longint edge_index);
    coef_edge.push_back(edge_index);
    coef_row.push_back(-1);
    coef_codeword.push_back(0);
  endfunction

  // Apply the coefficient changes due by this edge
  function void apply_coefficients(longint edge_index);
    int row;
    int codeword;
    while (coef_edge.size() > 0 && coef_edge[0] <= edge_index) begin
      void'(coef_edge.pop_front());
      row = coef_row.pop_front();
      codeword = coef_codeword.pop_front();
      if (row < 0) begin
        pfb.load_rows();
        coef_error_mark = 0;
      end else begin
        for (int k = 4 * codeword; k < 4 * codeword + 4; k++) pfb.rows[row][k] = 0;
        coef_error_mark = 1;
      end
    end
  endfunction

  function void push(bmcd_beam_cycle_t cycle);
    queue.push_back(cycle);
    while (queue.size() > lag) step(queue.pop_front());
  endfunction

  function void drain();
    while (queue.size() > 0) step(queue.pop_front());
    while (ready.size() > 0) begin
      void'(ready_edge.pop_front());
      process(ready.pop_front());
    end
    if (unit_open && last_position == BMCD_UNIT_TICKS - 1) process(unit);
    unit_open = 0;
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

  // Descriptors of one time slot of a frame, in slot order, giving their count
  function int issue(bmcd_plan_bank plan, int frame_number, int t, int flags = 0);
    bit [31:0] e;
    bit [BMCD_DESC_W-1:0] desc;
    int count;
    count = 0;
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      e = plan.entry[t][s];
      if (bmcd_entry::kind(e) == BMCD_TYPE_EMPTY) continue;
      count++;
      desc = bmcd_desc_fields::pack(bmcd_entry::kind(e), bmcd_entry::rate(e),
                                    bmcd_entry::modulation(e), bmcd_entry::length(e),
                                    bmcd_entry::terminal(e), s, t, frame_number % 256,
                                    BMCD_UNIT_TICKS * plan.l_ts * t, flags);
      post.write_descriptor(desc);
      descriptors++;
    end
    issued_frame = frame_number;
    issued_slot = t;
    return count;
  endfunction

  // Issue point of a time slot, taken into a running erasure run
  // The run reads one entry per cycle and spends RUN_SPACING cycles on every
  // entry it erases.
  function bit issue_point(bmcd_plan_bank plan, int frame_number, int t, longint edge_index);
    int erased;
    if (edge_index < erase_end) begin
      erased = issue(plan, frame_number, t, (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE));
      erase_end += BMCD_SLOTS + (RUN_SPACING - 1) * erased;
      return 1;
    end
    void'(issue(plan, frame_number, t));
    return 0;
  endfunction

  // Re-lock pulse: flush marks in post, then erasures for what the cut frame had not issued
  function void relock(bmcd_frame cut, longint edge_index);
    int slots_erased;
    int erased;
    post.relock();
    if (monitors != null) monitors.relock(edge_index);
    if (cut == null || issued_frame != cut.number) return;
    slots_erased = 0;
    erased = 0;
    for (int t = issued_slot + 1; t < cut.plan.n_ts; t++) begin
      erased += issue(cut.plan, cut.number, t, (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE));
      slots_erased++;
    end
    erased += issue(frame.plan, frame.number, 0, (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE));
    slots_erased++;
    erase_end = edge_index + longint'(BMCD_SLOTS) * slots_erased + (RUN_SPACING - 1) * erased;
  endfunction

  // Hand a unit to the post model and run the demodulator and packer on its beats
  function void process(bmcd_post_unit handed);
    bmcd_post_beat lanes[2][$];
    bmcd_vv_beat demod[$];
    bmcd_soft_record out[$];
    bmcd_model_record labelled;
    bit active[BMCD_SLOTS];
    post.process_unit(handed, lanes);
    if (monitors != null) monitors.put_lanes(lanes, now);
    foreach (active[s]) active[s] = 0;
    for (int l = 0; l < 2; l++)
      foreach (lanes[l][b]) begin
        if (BUILD_A) pre.put(lanes[l][b], demod);
        else vv.put(lanes[l][b], demod);
        active[lanes[l][b].slot] = 1;
      end
    if (BUILD_A) pre.unit_end(demod);
    else vv.unit_end(active, demod);
    foreach (demod[d]) packer.put(demod[d], out);
    foreach (out[r]) begin
      labelled = new();
      labelled.epoch = epoch;
      labelled.record = out[r];
      void'(records.try_put(labelled));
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

    // Every reset pulse starts a new epoch, as in the schedule
    if (cycle.reset) begin
      if (!in_reset) begin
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

    // Re-lock pulse two cycles after the strobe, before any hand-over at this edge
    if (frame != null && frame.relock && cycle.edge_index == frame.start + 2)
      relock((frame_index > 0 && schedule.frames[frame_index-1].epoch == epoch) ?
                 schedule.frames[frame_index-1] : null, cycle.edge_index);
    while (ready.size() > 0 && ready_edge[0] <= cycle.edge_index) begin
      void'(ready_edge.pop_front());
      process(ready.pop_front());
    end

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

      // Issue of the next time slot one unit into each time slot
      if (index % BMCD_UNIT_CYCLES == 0 &&
          (index / BMCD_UNIT_CYCLES) % frame.plan.l_ts == ISSUE_OFFSET) begin
        t = int'(index / BMCD_UNIT_CYCLES) / frame.plan.l_ts;
        if (t < frame.plan.n_ts - 1)
          frame.run_erased[t+1] = issue_point(frame.plan, frame.number, t + 1, cycle.edge_index);
        else if (t == frame.plan.n_ts - 1) begin
          if (!frame.next_known)
            $fatal(1, "chain: commit decision of frame %0d unresolved at its cutoff", frame.number);
          void'(issue_point(frame.next_plan, frame.number + 1, 0, cycle.edge_index));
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
      unit = new();
      unit.slot_enable = '1;
      unit_open = 0;
    end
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
    post.frame_ticks = frame.plan.frame_ticks();
  endfunction
endclass
