// Whole-path reference model

class bmcd_path_model;
  bmcd_plan_model plan;
  bmcd_in_model front;
  bmcd_pfb_model pfb;
  bmcd_fft_model fft;
  bmcd_post_model post;
  bmcd_vv_model vv;
  bmcd_soft_model soft_out;

  longint cycle;
  longint frame_cycle;
  int frame;
  longint unit_index;
  bmcd_post_unit unit;
  longint enable_first[BMCD_SLOTS][$];
  longint enable_last[BMCD_SLOTS][$];
  bmcd_soft_record records[$];
  bit enable_all;
  longint enabled_blocks;
  longint blocks;
  int issued;

  // Cycle 0 is the first frame start, earlier cycles only fill the filter history
  function new(bmcd_plan_model plan, longint origin = 0, int half_window = 16);
    this.plan = plan;
    front = new();
    pfb = new();
    fft = new();
    post = new(BMCD_UNIT_TICKS);
    vv = new(half_window);
    soft_out = new();
    cycle = origin;
    frame_cycle = 0;
    frame = 0;
    unit_index = 0;
    unit = new();
    enable_all = 0;
    enabled_blocks = 0;
    blocks = 0;
    issued = 0;
  endfunction

  function void load_prototype(int coef[BMCD_PROTO_TAPS/2]);
    foreach (coef[i]) pfb.coef[i] = coef[i];
    pfb.load_rows();
  endfunction

  // Descriptors of one time slot and the enable intervals of their bursts
  function void issue(int burst_frame, int t);
    bmcd_plan_table table_in;
    longint first;
    longint last;
    table_in = plan.at(burst_frame);
    if (t >= table_in.n_ts) return;
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      if (table_in.kind(t, s) == BMCD_TYPE_EMPTY) continue;
      post.write_descriptor(plan.descriptor(burst_frame, t, s));
      plan.enable_interval(burst_frame, t, s, first, last);
      enable_first[s].push_back(first);
      enable_last[s].push_back(last);
      issued++;
    end
  endfunction

  function bit [BMCD_SLOTS-1:0] slot_enable(longint block);
    bit [BMCD_SLOTS-1:0] vector;
    vector = enable_all ? '1 : '0;
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      while (enable_last[s].size() > 0 && enable_last[s][0] / BMCD_UNIT_TICKS < block) begin
        void'(enable_first[s].pop_front());
        void'(enable_last[s].pop_front());
      end
      foreach (enable_first[s][i])
      if (block >= enable_first[s][i] / BMCD_UNIT_TICKS &&
            block <= enable_last[s][i] / BMCD_UNIT_TICKS)
        vector[s] = 1'b1;
    end
    return vector;
  endfunction

  // One beam cycle
  function void step(bit [31:0] word);
    bmcd_in_sample conditioned;
    bmcd_plan_table table_in;
    bmcd_post_beat lanes[2][$];
    bmcd_vv_beat demod[$];
    longint offset;
    int tick;
    int position;
    int unit_ticks;
    bit tick_last;

    table_in = plan.at(frame);
    offset = cycle - frame_cycle;
    tick_last = cycle >= 0 && offset % BMCD_TICK_CYCLES == BMCD_TICK_POINT;
    tick = int'(offset / BMCD_TICK_CYCLES);
    conditioned = front.step(1'b1, word, tick_last, {8'(frame), 18'(tick)});
    pfb.push(conditioned.y_i, conditioned.y_q);

    if (tick_last) begin
      pfb.tick(tick);
      fft.run(pfb.u_i, pfb.u_q);

      // Plan issues time slot t + 1 from the first tick of unit 1 of time slot t
      unit_ticks = BMCD_UNIT_TICKS * table_in.l_ts;
      if (tick % unit_ticks == BMCD_UNIT_TICKS) begin
        if (tick / unit_ticks == table_in.n_ts - 1) issue(frame + 1, 0);
        else issue(frame, tick / unit_ticks + 1);
      end

      // Corner turn of one unit
      position = tick % BMCD_UNIT_TICKS;
      if (position == 0) begin
        unit = new();
        unit.slot_enable = slot_enable(unit_index);
      end
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        unit.x_re[position][s] = fft.x_re[s];
        unit.x_im[position][s] = fft.x_im[s];
      end
      unit.written[position] = 1;
      unit.tag[position] = {8'(frame), 18'(tick)};
      unit.saturated[position] = conditioned.tick_saturated;
      unit.coef_error[position] = 0;
      if (position == BMCD_UNIT_TICKS - 1) begin
        post.frame_ticks = table_in.frame_ticks();
        post.process_unit(unit, lanes);
        enabled_blocks += $countones(unit.slot_enable);
        blocks += BMCD_SLOTS;
        unit_index++;
        for (int l = 0; l < 2; l++) foreach (lanes[l][b]) vv.put(lanes[l][b], demod);
        foreach (demod[d]) soft_out.put(demod[d], records);
      end
    end

    cycle++;
    if (cycle - frame_cycle == longint'(table_in.frame_ticks()) * BMCD_TICK_CYCLES) begin
      frame_cycle = cycle;
      frame++;
    end
  endfunction

  function real occupancy();
    return (blocks > 0) ? real'(enabled_blocks) / blocks : 0.0;
  endfunction
endclass
