// Monitor and report tests

class bmcd_test_monitor_base extends bmcd_test;
  // Terminal offset in symbols by terminal number
  real truth[int];

  function new(bmcd_env env, string name);
    super.new(env, name);
  endfunction

  // Monitor bursts of one type and rate in the listed time slots, distinct slots per time slot
  function bmcd_plan_bank monitor_plan(int n_ts, int l_ts, int rate, int kind, int length,
                                       int time_slot_step, int first_terminal);
    bmcd_plan_bank plan;
    bmcd_plan_bank empty;
    bmcd_check_result result;
    bmcd_check_result repeated;
    int terminal;
    int slots[$];
    plan = new(n_ts, l_ts);
    empty = new(n_ts, l_ts);
    terminal = first_terminal;
    for (int t = 0; t < n_ts; t += time_slot_step) begin
      slots.delete();
      for (int s = 0; s < BMCD_SLOTS; s++) slots.push_back(s);
      slots.shuffle();
      foreach (slots[i]) begin
        plan.entry[t][slots[i]] = bmcd_entry::pack(kind, rate, BMCD_MOD_QPSK, length, terminal);
        result = bmcd_plan_checker::check(plan, empty);
        repeated = bmcd_plan_checker::check(plan, plan);
        if (!result.passed() || result.doubtful || !repeated.passed() || repeated.doubtful) begin
          plan.entry[t][slots[i]] = '0;
          break;
        end
        terminal++;
      end
    end
    return env.generator.finish(plan, "monitors");
  endfunction

  // Give every terminal of a plan its own timing offset
  function void set_offsets(bmcd_plan_bank plan, real offsets[$]);
    int index;
    bmcd_terminal source;
    index = 0;
    for (int t = 0; t < plan.n_ts; t++)
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      if (!bmcd_entry::monitor(plan.entry[t][s])) continue;
      source = env.terminal(bmcd_entry::terminal(plan.entry[t][s]));
      source.timing_offset = offsets[index%offsets.size()];
      truth[source.number] = source.timing_offset;
      index++;
    end
  endfunction

  // Run a plan from frame 1 for some frames, then let the last period drain
  task run_plan(bmcd_plan_bank plan, int frames);
    start_traffic(plan);
    repeat (frames) next_frame();
    env.finish(env.schedule.current.start, 1);
  endtask

  static function real wrap_symbol(real value);
    while (value >= 0.5) value -= 1.0;
    while (value < -0.5) value += 1.0;
    return value;
  endfunction

  static function real fraction_of(bmcd_report record);
    return real'($signed(record.beats[0][63:48])) / 65536.0;
  endfunction
endclass

// Single-burst timing error over one symbol of offsets at one rate
class bmcd_test_timing_sweep extends bmcd_test_monitor_base;
  int  rate;
  int  n_ts;
  int  l_ts;
  real limit_pct;
  // Terminal offsets by frame number, a period being one frame
  real frame_truth[int][int];

  function new(bmcd_env env);
    super.new(env, "timing_sweep");
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    // A time slot longer than the burst keeps each window out of the next time slot
    if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = (rate == 2) ? 3 : 8 >> rate;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 40 << rate;
    limit_pct = 1.0;
  endfunction

  // Offsets of one frame, interleaved with those of the other frames over one symbol
  function void frame_offsets(bmcd_plan_bank plan, int frame_number, int index, int frames);
    real offsets[$];
    int  bursts;
    bursts = plan.bursts(BMCD_TYPE_SYNC);
    for (int i = 0; i < bursts; i++)
    offsets.push_back(-0.5 + (i * frames + index + 0.5) / (bursts * frames));
    set_offsets(plan, offsets);
    foreach (truth[terminal]) frame_truth[frame_number%256][terminal] = truth[terminal];
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    real error;
    real sum;
    real worst;
    int count;
    int bursts;
    int frames;
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = 10.0;
    env.settings.max_frequency_ratio = 1e-3;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = monitor_plan(n_ts, l_ts, rate, BMCD_TYPE_SYNC, 128, 1, 1000);
    bursts = plan.bursts(BMCD_TYPE_SYNC);
    frames = (32 + bursts - 1) / bursts;
    $display("INFO %s, %0d frames", plan.describe(), frames);

    // Each frame's bursts take new offsets before the frame is placed on the beam
    frame_offsets(plan, 1, 0, frames);
    start_traffic(plan);
    for (int k = 1; k < frames; k++) begin
      frame_offsets(plan, k + 1, k, frames);
      next_frame();
    end
    next_frame();
    env.finish(env.schedule.current.start, 1);

    // One measurement per report, since each terminal sends once a period
    sum   = 0.0;
    worst = 0.0;
    count = 0;
    foreach (env.report_scoreboard.received[k]) begin
      bmcd_report record;
      record = env.report_scoreboard.received[k];
      if (record.kind != 1 || !frame_truth.exists(
              record.frame
          ) || !frame_truth[record.frame].exists(
              record.terminal
          ))
        continue;
      if (record.count() != 1 || record.missed() != 0) begin
        fail($sformatf("%s is not a single measurement", record.show()));
        continue;
      end
      error = wrap_symbol(fraction_of(record) - frame_truth[record.frame][record.terminal]);
      sum += error * error;
      if (error > worst || -error > worst) worst = (error > 0) ? error : -error;
      count++;
    end
    if (count < 32) fail($sformatf("only %0d single-burst reports", count));
    if (count == 0) return;
    $display("MEASURE top_timing_rms_rate%0d_pct %0.3f over %0d bursts, worst %0.3f, limit %0.1f",
             rate, 100.0 * $sqrt(sum / count), count, 100.0 * worst, limit_pct);
    if (100.0 * $sqrt(sum / count) > limit_pct)
      fail($sformatf(
           "timing RMS %0.3f%% of a symbol at rate code %0d", 100.0 * $sqrt(sum / count), rate));
  endtask
endclass

// Averaged reports of terminals whose readings fall on both sides of the half-symbol wrap
class bmcd_test_timing_wrap extends bmcd_test_monitor_base;
  static real OFFSETS[8] = '{-0.5, 0.497, -0.497, 0.493, -0.493, 0.499, -0.499, 0.495};
  int frames;

  function new(bmcd_env env);
    super.new(env, "timing_wrap");
    if (!$value$plusargs("frames=%d", frames)) frames = 7;
  endfunction

  // Readings of the model that a report of a terminal and first frame averages, and their
  // plain mean, which a report that summed the raw fractions would give
  function void readings(int terminal, int first_frame, int period, output int count,
                         output bit below, output bit above, output real raw_mean);
    bmcd_mon_meas meas;
    count = 0;
    below = 0;
    above = 0;
    raw_mean = 0.0;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (meas.kind != BMCD_TYPE_SYNC || meas.cause != BMCD_CAUSE_NONE) continue;
      if (meas.terminal != terminal || ((meas.frame - first_frame) & 255) >= period) continue;
      count++;
      raw_mean += real'(meas.fraction) / 65536.0;
      if (meas.fraction < -16384) below = 1;
      if (meas.fraction > 16384) above = 1;
    end
    if (count > 0) raw_mean /= count;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    real offsets[$];
    real error;
    real sum;
    real raw_sum;
    real raw_mean;
    real worst;
    int count;
    int straddled;
    int period;
    int readings_count;
    bit below;
    bit above;
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = 10.0;
    env.settings.max_frequency_ratio = 1e-3;
    env.beam.noise_rms = env.settings.noise_rms;
    period = env.report_period_frames;
    if (period < 2) $fatal(1, "%s: a report must average several bursts, set +period_frames", name);

    // Every terminal keeps its offset near the wrap for the whole run
    plan = monitor_plan(4, 40, 0, BMCD_TYPE_SYNC, 128, 1, 2000);
    foreach (OFFSETS[i]) offsets.push_back(OFFSETS[i]);
    set_offsets(plan, offsets);
    $display("INFO %s, %0d frames, periods of %0d frames", plan.describe(), frames, period);
    run_plan(plan, frames);

    // Compare each averaged report with its terminal's offset
    sum = 0.0;
    raw_sum = 0.0;
    worst = 0.0;
    count = 0;
    straddled = 0;
    foreach (env.report_scoreboard.received[k]) begin
      bmcd_report record;
      record = env.report_scoreboard.received[k];
      if (record.kind != 1 || !truth.exists(record.terminal)) continue;
      if (record.missed() != 0) fail($sformatf("%s has missed bursts", record.show()));
      if (record.count() < 2) continue;
      readings(record.terminal, record.frame, period, readings_count, below, above, raw_mean);
      if (readings_count != record.count())
        fail($sformatf(
             "%s averages %0d readings, the model made %0d",
             record.show(),
             record.count(),
             readings_count
             ));
      if (below && above) straddled++;
      error = wrap_symbol(raw_mean - truth[record.terminal]);
      raw_sum += error * error;
      error = wrap_symbol(fraction_of(record) - truth[record.terminal]);
      sum += error * error;
      if (error > worst || -error > worst) worst = (error > 0) ? error : -error;
      count++;
    end
    $display("MEASURE top_wrap_reports %0d averaged, %0d with readings on both sides of the wrap",
             count, straddled);
    if (count < 16) fail($sformatf("only %0d averaged reports", count));
    if (straddled < 4) fail($sformatf("only %0d reports straddle the wrap", straddled));
    if (count == 0) return;
    $display("MEASURE top_wrap_rms_pct %0.3f over %0d reports, worst %0.3f, limit 1.0",
             100.0 * $sqrt(sum / count), count, 100.0 * worst);

    // The run must be one that a sum of raw fractions would fail
    $display("MEASURE top_wrap_raw_sum_rms_pct %0.3f", 100.0 * $sqrt(raw_sum / count));
    if (100.0 * $sqrt(raw_sum / count) <= 1.0)
      fail("a sum of raw fractions would also meet the limit in this run");
    if (100.0 * $sqrt(sum / count) > 1.0)
      fail($sformatf("averaged timing RMS %0.3f%% of a symbol", 100.0 * $sqrt(sum / count)));
  endtask
endclass

// Each terminal is measured in the last time slot of a period and missed in the first time
// slot of the next, so the measurement reaches bmcd_rpt after the next period has opened and
// the miss before the drain of the period before has ended
class bmcd_test_period_edge extends bmcd_test_monitor_base;
  static int MEASURED_SLOTS[4] = '{5, 22, 37, 54};
  static int SILENT_SLOTS[4] = '{9, 26, 41, 58};
  int frames;

  function new(bmcd_env env);
    super.new(env, "period_edge");
    if (!$value$plusargs("frames=%d", frames)) frames = 5;
  endfunction

  function bmcd_plan_bank edge_plan();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    plan = new(4, 40);
    foreach (MEASURED_SLOTS[k]) begin
      plan.entry[3][MEASURED_SLOTS[k]] =
          bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 156, 3000 + k);
      plan.entry[0][SILENT_SLOTS[k]] =
          bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 64, 3000 + k);
    end
    result = bmcd_plan_checker::check(plan, plan);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    return env.generator.finish(plan, "period edge");
  endfunction

  function longint frame_start(int number);
    foreach (env.schedule.frames[i])
    if (env.schedule.frames[i].epoch == env.monitor_path.epoch &&
          env.schedule.frames[i].number == number)
      return env.schedule.frames[i].start;
    return -1;
  endfunction

  // Edge at which the report model ends the drain of the period that starts with a frame
  function longint drain_end(int first_frame);
    bmcd_rpt_model model;
    model = env.report_scoreboard.model;
    foreach (model.periods[i])
    if (model.periods[i].epoch == env.monitor_path.epoch &&
          model.periods[i].first_frame == first_frame % 256)
      return model.periods[i].drain_end;
    return -1;
  endfunction

  // Model beat of a terminal in one frame with the given cause, or null
  function bmcd_mon_meas beat_of(int terminal, int frame, bit missed);
    bmcd_mon_meas meas;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch) continue;
      if (meas.kind != BMCD_TYPE_SYNC || meas.terminal != terminal || meas.frame != frame % 256)
        continue;
      if ((meas.cause != BMCD_CAUSE_NONE) == missed) return meas;
    end
    return null;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_mon_meas measured;
    bmcd_mon_meas missed;
    int crossings;
    int reports;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    foreach (SILENT_SLOTS[k]) env.settings.empty_slot[SILENT_SLOTS[k]] = 1;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);
    plan = edge_plan();
    $display("INFO %s, %0d frames", plan.describe(), frames);
    run_plan(plan, frames);

    // Both beats of a terminal cross the period edge
    crossings = 0;
    for (int f = 1; f < frames; f++)
      for (int k = 0; k < 4; k++) begin
        measured = beat_of(3000 + k, f, 0);
        missed   = beat_of(3000 + k, f + 1, 1);
        if (measured == null || missed == null) begin
          fail($sformatf(
               "terminal %0d has no measured beat in frame %0d or no miss in frame %0d",
               3000 + k,
               f,
               f + 1
               ));
          continue;
        end
        $display("INFO terminal %0d measured in frame %0d at edge %0d, missed in the next at %0d",
                 3000 + k, f, measured.beat_cycle, missed.beat_cycle);
        $display("INFO frame %0d starts at edge %0d, the drain of frame %0d ends at %0d", f + 1,
                 frame_start(f + 1), f, drain_end(f));
        if (measured.beat_cycle > frame_start(f + 1) && missed.beat_cycle < drain_end(f))
          crossings++;
      end
    $display("MEASURE period_edge_crossings %0d", crossings);
    if (crossings < 4) fail($sformatf("only %0d terminals cross the period edge", crossings));

    // One measured and one missed burst in every report of a whole period
    reports = 0;
    foreach (env.report_scoreboard.received[key]) begin
      bmcd_report record;
      record = env.report_scoreboard.received[key];
      if (record.kind != 1 || record.terminal < 3000 || record.terminal > 3003) continue;
      if (record.frame < 2 || record.frame > frames) continue;
      if (record.count() != 1 || record.missed() != 1)
        fail($sformatf("%s, expected one measured and one missed burst", record.show()));
      reports++;
    end
    $display("MEASURE period_edge_reports %0d", reports);
    if (reports < 4 * (frames - 1))
      fail($sformatf("%0d reports of whole periods, expected %0d", reports, 4 * (frames - 1)));
  endtask
endclass

// Eight and nine synchronization windows at N_TS of 1, 2 and 3, each plan after an empty one
class bmcd_test_monitor_count extends bmcd_test_monitor_base;
  int terminal;

  function new(bmcd_env env);
    super.new(env, "monitor_count");
    terminal = 1000;
  endfunction

  // Synchronization bursts at rate code 0 in distinct random slots, counted per time slot
  function bmcd_plan_bank sync_plan(int n_ts, int length, int ts_0, int ts_1, int ts_2);
    bmcd_plan_bank plan;
    int counts[3];
    int slots[$];
    int next;
    plan = new(n_ts, 40);
    counts = '{ts_0, ts_1, ts_2};
    for (int s = 0; s < BMCD_SLOTS; s++) slots.push_back(s);
    slots.shuffle();
    next = 0;
    foreach (counts[t])
    for (int k = 0; k < counts[t]; k++) begin
      plan.entry[t][slots[next]] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, length,
                                                    terminal);
      next++;
      terminal++;
    end
    return env.generator.finish(plan, $sformatf("%0d synchronization", ts_0 + ts_1 + ts_2));
  endfunction

  // Commit a plan and require the verdict, which the environment also compares with the model
  task commit_expect(bmcd_plan_bank plan, bit expected, string what);
    bit passed;
    write_shadow(plan);
    commit_plan(plan, passed);
    if (passed != expected && passed) fail($sformatf("%s passed", what));
    else if (passed != expected) fail($sformatf("%s was rejected", what));
    else if (passed) $display("INFO %s passes as expected", what);
    else $display("INFO %s is rejected as expected", what);
    if (passed) while (env.schedule.busy()) next_frame();
  endtask

  function bmcd_plan_bank empty_plan(int n_ts);
    bmcd_plan_bank plan;
    plan = new(n_ts, 40);
    return env.generator.finish(plan, "empty");
  endfunction

  // Run a passing plan for some frames, then return to an empty plan
  task run_then_empty(bmcd_plan_bank plan, string what, int frames);
    commit_expect(plan, 1, what);
    repeat (frames) next_frame();
    commit_expect(empty_plan(plan.n_ts), 1, "empty plan");
  endtask

  virtual task body();
    int value;
    int planned;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    start_traffic(empty_plan(1));

    // Short windows in a frame of one time slot
    commit_expect(sync_plan(1, 16, 9, 0, 0), 0, "N_TS 1, nine synchronization bursts");
    run_then_empty(sync_plan(1, 16, 8, 0, 0), "N_TS 1, eight synchronization bursts", 4);

    // Spilling windows touch both time slots from either end
    commit_expect(sync_plan(2, 158, 4, 5, 0), 0, "N_TS 2, nine spilling synchronization bursts");
    run_then_empty(sync_plan(2, 158, 4, 4, 0), "N_TS 2, eight spilling synchronization bursts", 3);

    // Spilling windows in time slots 1 and 2 touch all three time slots
    commit_expect(sync_plan(3, 158, 0, 5, 4), 0, "N_TS 3, nine spilling synchronization bursts");
    run_then_empty(sync_plan(3, 158, 0, 4, 4), "N_TS 3, eight spilling synchronization bursts", 3);
    next_frame();
    env.finish(env.schedule.current.start, 1);

    // Every window of an accepted plan found a free context
    env.regs.read_counter(REG_TMON_NO_MONITOR, value);
    env.regs.read_counter(REG_TMON_MEASURED, planned);
    $display("MEASURE tmon_measured %0d no_monitor %0d", planned, value);
    if (value != 0) fail($sformatf("%0d synchronization bursts found no free context", value));
    if (planned == 0) fail("no synchronization burst was measured");
  endtask
endclass

// Acquisition offsets inside and outside the window
class bmcd_test_acquisition extends bmcd_test_monitor_base;
  static real DISTANCES[9] = '{7.5, 8.0, 8.5, 9.0, 10.0, 10.5, 12.0, 16.0, 20.0};

  function new(bmcd_env env);
    super.new(env, "acquisition");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    real offsets[$];
    real timing;
    real error;
    real x;
    int whole;
    int fraction;
    int seen[int];
    int hits;
    int flagged;
    int bursts;
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Empty time slots on both sides leave room for offsets of up to 20 symbols
    plan = monitor_plan(16, 32, 0, BMCD_TYPE_ACQ, 128, 2, 2000);
    bursts = plan.bursts(BMCD_TYPE_ACQ);
    $display("INFO %s", plan.describe());
    foreach (DISTANCES[i]) begin
      offsets.push_back(DISTANCES[i]);
      offsets.push_back(-DISTANCES[i]);
    end
    if (bursts < offsets.size())
      fail($sformatf("only %0d acquisition bursts for %0d offsets", bursts, offsets.size()));
    set_offsets(plan, offsets);
    run_plan(plan, 1);

    // Every record against the outcome the window rules promise
    hits = 0;
    flagged = 0;
    foreach (env.report_scoreboard.received[k]) begin
      bmcd_report record;
      record = env.report_scoreboard.received[k];
      if (record.kind != 2 || !truth.exists(record.terminal)) continue;
      x = truth[record.terminal];
      seen[int'(10.0*x)] = seen.exists(int'(10.0 * x)) ? seen[int'(10.0*x)] + 1 : 1;
      whole = int'($signed(record.beats[1][20:16]));
      fraction = int'($signed(record.beats[0][63:48]));
      timing = whole + fraction / 65536.0;
      error = timing - x;
      // The half-symbol code stands for early or late alike
      if (fraction == -32768 && (error + 1.0 < 0.05 && error + 1.0 > -0.05)) error += 1.0;
      $display("INFO acquisition at %0.1f symbols: %s, timing %0.3f", x, record.show(), timing);
      if (x <= 8.0 && x >= -8.0) begin
        if (record.beats[0][24:22] != 0 || record.beats[0][25])
          fail($sformatf("%0.1f symbols missed or flagged outside: %s", x, record.show()));
        else if (error > 0.05 || error < -0.05)
          fail($sformatf("%0.1f symbols reported at %0.3f", x, timing));
        else hits++;
        continue;
      end

      // Beyond 8.25 symbols every burst is flagged, and past 16 it may have no signal as well
      if (!record.beats[0][25])
        fail($sformatf("%0.1f symbols not flagged, reported at %0.3f", x, timing));
      else if (record.beats[0][24:22] != 0 &&
               !(record.beats[0][24:22] == BMCD_CAUSE_NO_SIGNAL && (x > 16.0 || x < -16.0)))
        fail($sformatf("%0.1f symbols flagged with cause %0d", x, record.beats[0][24:22]));
      else flagged++;
    end
    foreach (offsets[i])
      if (!seen.exists(int'(10.0 * offsets[i])))
        fail($sformatf("no record at %0.1f symbols", offsets[i]));
    $display("MEASURE top_acquisition_inside_right %0d flagged %0d of %0d records", hits, flagged,
             env.report_scoreboard.acquisitions);
  endtask
endclass
