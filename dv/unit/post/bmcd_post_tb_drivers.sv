// FFT stream, descriptor and lookup drivers

class bmcd_post_stream_driver;
  virtual bmcd_post_tb_if vif;
  bmcd_post_config cfg;
  bmcd_post_random rng;
  bmcd_post_generator gen;
  bit active;
  bit first_tick_of_start;
  longint tick;
  int position;
  int pair_index;
  bit valid_cycle[BMCD_TICK_CYCLES];
  int order_a[32];
  int order_b[32];
  int x_re[BMCD_SLOTS];
  int x_im[BMCD_SLOTS];
  bit saturated;
  bit coef_error;
  bmcd_post_unit unit;
  bmcd_post_unit done_unit;
  bit unit_started;
  longint started_unit;
  longint ticks_sent;

  function new(virtual bmcd_post_tb_if vif, bmcd_post_config cfg, bmcd_post_random rng,
               bmcd_post_generator gen);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.gen = gen;
    active = 0;
    ticks_sent = 0;
  endfunction

  function void start();
    active = 1;
    first_tick_of_start = 1;
    tick = gen.first_tick;
    position = 0;
    unit = null;
  endfunction

  function void stop();
    active = 0;
    unit   = null;
  endfunction

  function int sample_value();
    return rng.range(-cfg.amplitude, cfg.amplitude);
  endfunction

  function void shuffle(ref int order[32]);
    int swap;
    int j;
    foreach (order[i]) order[i] = i;
    for (int i = 31; i > 0; i--) begin
      j = rng.below(i + 1);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endfunction

  // Draw the bins, marks and gap cycles of one tick
  function void new_tick();
    int idle;
    int place;
    foreach (valid_cycle[i]) valid_cycle[i] = 1;
    idle = 0;

    // Keep every unit exactly 320 cycles after the last for the erasure queue test
    if (cfg.mode == "equeue") begin
      foreach (valid_cycle[i]) valid_cycle[i] = i < 32;
      idle = BMCD_TICK_CYCLES - 32;
    end
    while (idle < BMCD_TICK_CYCLES - 32) begin
      place = rng.below(BMCD_TICK_CYCLES);
      if (first_tick_of_start && place == 0) continue;
      if (valid_cycle[place]) begin
        valid_cycle[place] = 0;
        idle++;
      end
    end
    shuffle(order_a);
    shuffle(order_b);
    foreach (x_re[s]) begin
      x_re[s] = sample_value();
      x_im[s] = sample_value();
    end
    saturated = rng.percent(cfg.sat_pct);
    coef_error = rng.percent(cfg.coef_pct);
    pair_index = 0;
    first_tick_of_start = 0;
  endfunction

  function void drive_idle();
    vif.s_valid = 1'b0;
    vif.s_first = 1'b0;
    vif.s_bin_a = 6'(rng.next());
    vif.s_bin_b = 6'(rng.next());
    vif.s_data_a = 36'(rng.next());
    vif.s_data_b = 36'(rng.next());
    vif.s_tag = 26'(rng.next());
    vif.s_saturated = 1'(rng.next());
    vif.s_coef_error = 1'(rng.next());
  endfunction

  function bit [35:0] pack(int bin);
    return {18'(x_im[bin]), 18'(x_re[bin])};
  endfunction

  // One cycle of the stream, reports a unit handed over in done_unit
  function void step();
    int k;
    int bin_a;
    int bin_b;
    done_unit = null;
    unit_started = 0;
    if (!active) begin
      drive_idle();
      return;
    end
    if (position == 0) begin
      new_tick();
      if (tick % BMCD_UNIT_TICKS == 0) vif.slot_enable = gen.enable_of(tick / BMCD_UNIT_TICKS - 1);
    end

    if (!valid_cycle[position]) drive_idle();
    else begin
      k = int'(tick % BMCD_UNIT_TICKS);

      // Hand over at the first pair of a unit
      if (pair_index == 0 && k == 0) begin
        if (unit != null) begin
          unit.slot_enable = gen.enable_of(tick / BMCD_UNIT_TICKS - 1);
          done_unit = unit;
        end
        unit = new();
        unit_started = 1;
        started_unit = tick / BMCD_UNIT_TICKS;
      end
      if (pair_index == 0) begin
        unit.written[k] = 1;
        unit.tag[k] = gen.tag_of(tick);
        unit.saturated[k] = saturated;
        unit.coef_error[k] = coef_error;
        foreach (x_re[s]) begin
          unit.x_re[k][s] = x_re[s];
          unit.x_im[k][s] = x_im[s];
        end
      end

      bin_a = order_a[pair_index];
      bin_b = 32 + order_b[pair_index];
      vif.s_valid = 1'b1;
      vif.s_first = (pair_index == 0);
      vif.s_bin_a = 6'(bin_a);
      vif.s_bin_b = 6'(bin_b);
      vif.s_data_a = pack(bin_a);
      vif.s_data_b = pack(bin_b);
      vif.s_tag = gen.tag_of(tick);
      vif.s_saturated = saturated;
      vif.s_coef_error = coef_error;
      pair_index++;
    end

    // Advance to the next tick
    position++;
    if (position == BMCD_TICK_CYCLES) begin
      position = 0;
      ticks_sent++;
      tick++;
      if (tick > gen.end_tick) active = 0;
    end
  endfunction
endclass

// Descriptors of time slot t + 1 from unit 1 of time slot t, one a cycle in slot order
class bmcd_post_desc_driver;
  virtual bmcd_post_tb_if vif;
  bmcd_post_config cfg;
  bmcd_post_random rng;
  bmcd_post_generator gen;
  bmcd_post_burst waiting[$];
  longint ready_cycle[$];
  int issued;

  function new(virtual bmcd_post_tb_if vif, bmcd_post_config cfg, bmcd_post_random rng,
               bmcd_post_generator gen);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.gen = gen;
    issued   = 0;
  endfunction

  function void clear();
    waiting.delete();
    ready_cycle.delete();
  endfunction

  // Erasure queue test. The lane 1 erasures reach their store in every cycle from three before
  // the arrival of the unit holding the expiry to 48 after it, so no expiry check is made until
  // lane 0 sends the unit's beats. The check then comes in the one cycle without a store, and the
  // lane 0 erasures reach their store from the next cycle on, while the expiry is still queued.
  function void schedule_erasure_queue(longint cycle);
    longint first;
    longint next;
    first = cycle + BMCD_UNIT_TICKS * BMCD_TICK_CYCLES + 2 - 3 - (BMCD_TERM_LATENCY + 1);
    next  = first;
    foreach (gen.hold_list[i]) begin
      waiting.push_back(gen.hold_list[i]);
      ready_cycle.push_back(next++);
    end
    next++;
    foreach (gen.erased_list[i]) begin
      waiting.push_back(gen.erased_list[i]);
      ready_cycle.push_back(next++);
    end
    $display("INFO cycle %0d: %0d lane 1 and %0d lane 0 erasures from cycle %0d", cycle,
             gen.hold_list.size(), gen.erased_list.size(), first);
  endfunction

  function void unit_started(longint unit, longint cycle);
    int time_slot;
    bmcd_post_burst list[$];
    bmcd_post_burst swap;
    if (cfg.mode == "equeue" && unit == longint'(cfg.l_ts) * gen.expiry_ts)
      schedule_erasure_queue(cycle);
    if ((cfg.mode == "eidle" || cfg.mode == "ebusy") && unit == gen.erasure_unit)
      foreach (gen.erased_list[i]) begin
        waiting.push_back(gen.erased_list[i]);
        ready_cycle.push_back(cycle + gen.erasure_offsets[i]);
      end
    if (unit % cfg.l_ts != BMCD_ISSUE_OFFSET) return;
    time_slot = int'(unit / cfg.l_ts) + 1;
    if (!gen.issue_list.exists(time_slot)) return;
    list = gen.issue_list[time_slot];

    // Sort by slot
    for (int i = 0; i < list.size(); i++)
    for (int j = list.size() - 1; j > i; j--)
    if (list[j].slot < list[j-1].slot) begin
      swap = list[j];
      list[j] = list[j-1];
      list[j-1] = swap;
    end
    foreach (list[i]) begin
      waiting.push_back(list[i]);
      ready_cycle.push_back(cycle + cfg.issue_delay);
    end
  endfunction

  function bmcd_post_burst step(longint cycle);
    bmcd_post_burst burst;
    if (waiting.size() > 0 && ready_cycle[0] <= cycle) begin
      burst = waiting.pop_front();
      void'(ready_cycle.pop_front());
      vif.desc_valid = 1'b1;
      vif.desc = burst.desc;
      burst.issued = cycle;
      issued++;
      return burst;
    end
    vif.desc_valid = 1'b0;
    vif.desc = {rng.next(), rng.next()};
    return null;
  endfunction
endclass

// Terminal frequency and slot phase tables of csr
class bmcd_post_lookup;
  virtual bmcd_post_tb_if vif;
  bmcd_post_config cfg;
  bmcd_post_random rng;
  int term_freq[1 << BMCD_TERMINAL_W];
  bit term_error[1 << BMCD_TERMINAL_W];
  int slot_phase[BMCD_SLOTS];
  longint term_due[$];
  int term_pending[$];
  longint phase_due[$];
  int phase_pending[$];
  bit last_desc_valid;
  int last_terminal;
  int term_lookups;
  int phase_lookups;
  int errors;

  function new(virtual bmcd_post_tb_if vif, bmcd_post_config cfg, bmcd_post_random rng);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    foreach (term_freq[t]) begin
      term_freq[t] = cfg.words ? rng.range(-32768, 32767) : 0;
      if (cfg.words && term_freq[t] == 0) term_freq[t] = 1;
      term_error[t] = rng.percent(cfg.term_error_pct);
    end
    foreach (slot_phase[s]) slot_phase[s] = cfg.words ? rng.below(65536) : 0;
    term_lookups = 0;
    phase_lookups = 0;
    errors = 0;
    clear();
  endfunction

  function void clear();
    term_due.delete();
    term_pending.delete();
    phase_due.delete();
    phase_pending.delete();
    last_desc_valid = 0;
  endfunction

  // Copy the tables into the model
  function void load(bmcd_post_model model);
    foreach (term_freq[t]) begin
      model.term_frequency[t] = term_error[t] ? 0 : term_freq[t];
      model.term_error[t] = term_error[t];
    end
    foreach (slot_phase[s]) model.slot_phase[s] = slot_phase[s];
  endfunction

  function void step(longint cycle, bit desc_valid, int terminal);
    // Request timing against the descriptor of the previous cycle
    if (vif.term_req !== last_desc_valid) begin
      $display("ERROR cycle %0d: term_req %0b after desc_valid %0b", cycle, vif.term_req,
               last_desc_valid);
      errors++;
    end else if (vif.term_req && vif.term_index != 12'(last_terminal)) begin
      $display("ERROR cycle %0d: term_index %0d for terminal %0d", cycle, vif.term_index,
               last_terminal);
      errors++;
    end
    last_desc_valid = desc_valid;
    last_terminal   = terminal;

    if (vif.term_req === 1'b1) begin
      term_due.push_back(cycle + BMCD_TERM_LATENCY);
      term_pending.push_back(int'(vif.term_index));
      term_lookups++;
    end
    if (vif.phase_req === 1'b1) begin
      phase_due.push_back(cycle + 1);
      phase_pending.push_back(int'(vif.phase_slot));
      phase_lookups++;
    end

    // Answers only in their own cycle, noise otherwise
    if (term_due.size() > 0 && term_due[0] == cycle) begin
      void'(term_due.pop_front());
      vif.term_freq  = 16'(term_error[term_pending[0]] ? 0 : term_freq[term_pending[0]]);
      vif.term_error = term_error[term_pending[0]];
      void'(term_pending.pop_front());
    end else begin
      vif.term_freq  = 16'(rng.next());
      vif.term_error = 1'(rng.next());
    end
    if (phase_due.size() > 0 && phase_due[0] == cycle) begin
      void'(phase_due.pop_front());
      vif.phase_word = 16'(slot_phase[phase_pending[0]]);
      void'(phase_pending.pop_front());
    end else vif.phase_word = 16'(rng.next());
  endfunction
endclass
