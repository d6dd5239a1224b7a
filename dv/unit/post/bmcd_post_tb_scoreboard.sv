// Lane beat comparison and burst accounting

class bmcd_post_scoreboard;
  bmcd_post_generator gen;
  // Expected beats of each lane by the cycle in which they leave
  bmcd_post_beat due[2][longint];
  bmcd_post_burst slot_bursts[BMCD_SLOTS][$];
  longint last_tick[BMCD_SLOTS];
  bit have_last[BMCD_SLOTS];
  int errors;
  int compared[2];
  int samples[3];
  int on_time[3];
  int markers;
  int unmatched_markers;
  int order_steps_back;
  int dropped_by_reset;
  int max_errors;
  // Erasure markers and the output cycles of every beat seen, for the erasure tests
  bmcd_post_beat erasures_seen[$];
  int erasure_lanes[$];
  longint erasure_cycles[$];
  bit lane_busy[2][longint];
  // Erasures of forced-off bursts that the model placed in no cycle, judged from the plan instead
  int unplaced_forced;

  function new(bmcd_post_generator gen);
    this.gen = gen;
    errors   = 0;
    foreach (compared[l]) compared[l] = 0;
    foreach (samples[r]) begin
      samples[r] = 0;
      on_time[r] = 0;
    end
    markers = 0;
    unmatched_markers = 0;
    order_steps_back = 0;
    dropped_by_reset = 0;
    max_errors = 10;
    unplaced_forced = 0;
  endfunction

  // An erasure marker of a burst that the forced-off test expects to be erased before its marker
  function bit is_forced_erasure(bmcd_post_beat beat);
    bit [BMCD_DESC_W-1:0] mask;
    mask = '1;
    mask[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b0;
    mask[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b0;
    if (!is_erasure(beat)) return 0;
    foreach (gen.forced_list[i])
    if (beat.slot == gen.forced_list[i].slot && beat.tag == gen.tag_of(
            gen.forced_list[i].start
        ) && (beat.desc & mask) == (gen.forced_list[i].desc & mask))
      return 1;
    return 0;
  endfunction

  static function bit is_erasure(bmcd_post_beat beat);
    return beat.marker && beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE];
  endfunction

  // Index the plan by slot for the accounting
  function void new_plan();
    foreach (slot_bursts[s]) begin
      slot_bursts[s].delete();
      have_last[s] = 0;
    end
    foreach (gen.bursts[i]) slot_bursts[gen.bursts[i].slot].push_back(gen.bursts[i]);
  endfunction

  // File model beats under their leave cycle, one beat per lane and cycle
  function void add_expected(ref bmcd_post_beat lane_beats[2][$]);
    foreach (lane_beats[l]) begin
      foreach (lane_beats[l][i]) begin
        if (lane_beats[l][i].leave < 0)
          fail($sformatf(
               "lane %0d: model beat without a leave cycle, %s", l, lane_beats[l][i].describe()));
        else if (due[l].exists(lane_beats[l][i].leave))
          fail($sformatf(
               "lane %0d cycle %0d: model places two beats, %s and %s",
               l,
               lane_beats[l][i].leave,
               due[l][lane_beats[l][i].leave].describe(),
               lane_beats[l][i].describe()
               ));
        else due[l][lane_beats[l][i].leave] = lane_beats[l][i];
      end
      lane_beats[l].delete();
    end
  endfunction

  function void fail(string text);
    errors++;
    $display("ERROR %s", text);
    if (errors >= max_errors) $fatal(1, "too many mismatches");
  endfunction

  // Expected beats whose cycle has passed without them
  function void check_missing(longint cycle);
    longint when;
    foreach (due[l])
    while (due[l].first(
        when
    ) && when < cycle) begin
      fail($sformatf("cycle %0d lane %0d: expected %s never came", when, l, due[l][when].describe()
           ));
      due[l].delete(when);
    end
  endfunction

  function void check(int lane, bmcd_post_beat beat, longint cycle);
    bmcd_post_beat want;
    lane_busy[lane][cycle] = 1;
    if (is_erasure(beat)) begin
      erasures_seen.push_back(beat);
      erasure_lanes.push_back(lane);
      erasure_cycles.push_back(cycle);
    end
    if (!due[lane].exists(cycle)) begin
      if (is_forced_erasure(beat)) begin
        $display("INFO cycle %0d lane %0d: the model places no %s, judged from the plan", cycle,
                 lane, beat.describe());
        unplaced_forced++;
        return;
      end
      fail($sformatf("cycle %0d lane %0d: unexpected %s", cycle, lane, beat.describe()));
      return;
    end
    want = due[lane][cycle];
    due[lane].delete(cycle);
    compared[lane]++;
    if (!want.same(beat))
      fail($sformatf(
           "cycle %0d lane %0d beat %0d\n  got  %s\n  want %s",
           cycle,
           lane,
           compared[lane],
           beat.describe(),
           want.describe()
           ));
    account(beat);
  endfunction

  function bit is_erasure_at(int lane, longint cycle);
    foreach (erasure_cycles[i])
    if (erasure_cycles[i] == cycle && erasure_lanes[i] == lane) return 1;
    return 0;
  endfunction

  // Credit markers and on-time samples to the planned bursts
  function void account(bmcd_post_beat beat);
    longint tick;
    bmcd_post_burst burst;
    bit found;
    tick  = gen.tick_of(beat.tag);
    found = 0;
    if (beat.marker) begin
      markers++;
      foreach (slot_bursts[beat.slot][i]) begin
        burst = slot_bursts[beat.slot][i];
        if (burst.start == tick && !found) begin
          burst.markers++;
          found = 1;
        end
      end
      if (!found) unmatched_markers++;
      return;
    end

    if (beat.rate > 2) return;
    samples[beat.rate]++;
    if (have_last[beat.slot] && tick <= last_tick[beat.slot]) order_steps_back++;
    have_last[beat.slot] = 1;
    last_tick[beat.slot] = tick;
    if (!beat.on_time) return;
    on_time[beat.rate]++;
    foreach (slot_bursts[beat.slot][i]) begin
      burst = slot_bursts[beat.slot][i];
      if (burst.effective_rate() == beat.rate && tick >= burst.start &&
          tick <= burst.last_symbol() && (tick - burst.start) % burst.symbol_ticks() == 0)
        burst.on_time++;
    end
  endfunction

  function void flush();
    foreach (due[l]) begin
      dropped_by_reset += due[l].num();
      due[l].delete();
    end
  endfunction

  // Every planned burst gets one marker and all of its on-time samples at its rate
  function void check_bursts(bit require_markers, bit require_complete, output int marked,
                             output int complete);
    marked   = 0;
    complete = 0;
    foreach (gen.bursts[i]) begin
      if (gen.bursts[i].markers == 1) marked++;
      else if (require_markers)
        fail($sformatf("%s has %0d markers", gen.bursts[i].describe(), gen.bursts[i].markers));
      if (gen.bursts[i].on_time == gen.bursts[i].span()) complete++;
      else if (require_complete)
        fail($sformatf(
             "%s has %0d of its on-time samples", gen.bursts[i].describe(), gen.bursts[i].on_time));
    end
  endfunction

  function void check_drained();
    longint when;
    foreach (due[l])
    if (due[l].first(when))
      fail($sformatf(
           "lane %0d: %0d expected beats never came, first %s at cycle %0d",
           l,
           due[l].num(),
           due[l][when].describe(),
           when
           ));
  endfunction
endclass
