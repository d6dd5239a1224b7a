// Build A preamble burst tests

// Symbol error rate near 1e-2 at every rate, against theory with the use case 5 margin
class bmcd_test_preamble_ser extends bmcd_test_full_load;
  real esn0;
  real limit_db[2];

  function new(bmcd_env env);
    super.new(env, "preamble_ser");
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 9.6;
    full_length = 1;
    clean = 0;
    // Use case 1 limits plus the further 1 dB of use case 5
    limit_db = '{2.0, 2.5};
  endfunction

  virtual function void setup();
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = esn0;
    env.settings.psk8_extra_db = 5.4;
    env.settings.preamble_offset = 4.0;
  endfunction

  virtual task body();
    super.body();
    report_ser(limit_db[0], limit_db[1], 1);
    report_rates();
  endtask

  // Loss of every rate and modulation on its own
  function void report_rates();
    real rate;
    real set_db;
    real loss;
    longint count;
    longint wrong;
    for (int m = 0; m < 2; m++)
      for (int r = 0; r < 3; r++) begin
        count = env.scoreboard.rate_symbols[m][r];
        wrong = env.scoreboard.rate_symbol_errors[m][r];
        set_db = env.settings.esn0_db + (m ? env.settings.psk8_extra_db : 0.0);
        if (count == 0 || wrong == 0) begin
          fail($sformatf("%s at rate code %0d: %0d errors in %0d symbols, nothing to measure",
                         m ? "8PSK" : "QPSK", r, wrong, count));
          continue;
        end
        rate = real'(wrong) / count;
        loss = set_db - equivalent_esn0(m ? 8 : 4, rate);
        $display("MEASURE %s rate %0d symbols %0d symbol_errors %0d ser %0.5f loss_db %0.2f limit %0.1f",
                 m ? "8psk" : "qpsk", r, count, wrong, rate, loss, limit_db[m]);
        if (loss > limit_db[m])
          fail($sformatf("%s loss %0.2f dB at rate code %0d", m ? "8PSK" : "QPSK", loss, r));
      end
  endfunction
endclass

// Back-to-back bursts of two terminals per slot with far-apart frequency words
class bmcd_test_frequency_release extends bmcd_test;
  int word;

  function new(bmcd_env env);
    super.new(env, "frequency_release");
    if (!$value$plusargs("word=%d", word)) word = 15000;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bit [31:0] e;
    int terminal;
    int changes;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Terminals 2 s and 2 s + 1 take turns in slot s with words of opposite sign
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      env.set_terminal_word(2 * s, word - int'($urandom % 1000));
      env.set_terminal_word(2 * s + 1, -word + int'($urandom % 1000));
    end
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 1);
    changes = 0;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        e = plan.entry[t][s];
        if (bmcd_entry::kind(e) != BMCD_TYPE_DATA) continue;
        terminal = 2 * s + t % 2;
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, bmcd_entry::rate(e),
                                            bmcd_entry::modulation(e), bmcd_entry::length(e),
                                            terminal);
        changes++;
      end
    $display("INFO %s, %0d bursts with terminal words of +-%0d", plan.describe(), changes, word);
    env.scoreboard.burst_error_limit = CLEAN_BURST_ERRORS;
    start_traffic(plan);
    repeat (3) next_frame();
    env.check_counters();
    check_no_erasures();
    env.finish(env.schedule.current.start, 1);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    check_clean_errors();
  endtask
endclass

// Bursts 4 symbols late and 4 early in turn, at the least gap the plan checker allows
class bmcd_test_early_late extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "early_late");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_plan_checker::burst_span_t spans[$];
    int gap;
    int least;
    int tight;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.settings.preamble_pattern = '{4.0, -4.0};
    env.beam.noise_rms = env.settings.noise_rms;
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 1);

    // Every gap is the least one, 8 symbols, so a late burst ends where the next early one starts
    least = 1 << 30;
    tight = 0;
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      bmcd_plan_checker::spans(plan, s, spans);
      for (int i = 1; i < spans.size(); i++) begin
        gap = (spans[i].start - spans[i-1].stop) / bmcd_entry::symbol_ticks(spans[i].rate);
        if (gap < least) least = gap;
        if (gap == PREAMBLE_GAP) tight++;
      end
    end
    $display("MEASURE least_gap_symbols %0d gaps_at_least %0d", least, tight);
    if (least != PREAMBLE_GAP || tight == 0) fail("the plan has no burst pair at the least gap");

    env.scoreboard.burst_error_limit = CLEAN_BURST_ERRORS;
    start_traffic(plan);
    repeat (3) next_frame();
    env.check_counters();
    check_no_erasures();
    env.finish(env.schedule.current.start, 1);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    check_clean_errors();
  endtask
endclass
