// Phase ambiguity boundary test

// Every data burst at a boundary of the phase ambiguity, half of them drifting across it
class bmcd_test_ambiguity extends bmcd_test_full_load;
  real esn0;
  real psk8_esn0;
  real window_deg;
  real drift_deg;
  real offset_deg;
  int  burst_limit;

  function new(bmcd_env env);
    super.new(env, "ambiguity");
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 12.0;
    if (!$value$plusargs("psk8_esn0=%f", psk8_esn0)) psk8_esn0 = 18.0;
    if (!$value$plusargs("window_deg=%f", window_deg)) window_deg = 0.5;
    if (!$value$plusargs("drift_deg=%f", drift_deg)) drift_deg = 6.0;
    // A control run away from the boundary
    if (!$value$plusargs("offset_deg=%f", offset_deg)) offset_deg = 0.0;
    if (!$value$plusargs("burst_limit=%d", burst_limit)) burst_limit = 3;
    full_length = 1;
  endfunction

  virtual function void setup();
    real degree;
    degree = 3.14159265358979323846 / 180.0;
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = esn0;
    env.settings.psk8_extra_db = psk8_esn0 - esn0;
    env.settings.boundary_window = window_deg * degree;
    env.settings.boundary_drift = drift_deg * degree;
    env.settings.boundary_offset = offset_deg * degree;
    env.scoreboard.burst_error_limit = burst_limit;
    $display(
        "INFO carrier phase within %0.2f deg of %0.1f deg past a boundary, drift up to %0.1f deg",
        window_deg, offset_deg, drift_deg);
  endfunction

  virtual task body();
    real rate;
    real limit;
    real set_db;
    super.body();

    // Bursts placed and the worst of them
    $display("MEASURE boundary_bursts %0d crossing_bursts %0d", env.boundary_bursts,
             env.crossing_bursts);
    for (int m = 0; m < 2; m++)
      $display(
          "MEASURE %s worst_burst_errors %0d longest_error_run %0d",
          m ? "8psk" : "qpsk",
          env.scoreboard.burst_errors_max[m],
          env.scoreboard.burst_run_max[m]
      );
    $display("MEASURE bursts_over_limit %0d limit %0d", env.scoreboard.bursts_over_limit,
             burst_limit);
    if (env.boundary_bursts == 0) fail("no burst was placed at a boundary");
    if (env.crossing_bursts == 0) fail("no burst crosses a boundary");
    if (env.scoreboard.bursts_over_limit != 0)
      fail($sformatf(
           "%0d bursts with more than %0d symbol errors",
           env.scoreboard.bursts_over_limit,
           burst_limit
           ));

    // Pooled SER against theory with the use-case loss taken off the Es/N0
    for (int m = 0; m < 2; m++) begin
      set_db = m ? psk8_esn0 : esn0;
      if (env.scoreboard.symbols[m] == 0) begin
        fail($sformatf("no %s symbols scored", m ? "8PSK" : "QPSK"));
        continue;
      end
      rate  = real'(env.scoreboard.symbol_errors[m]) / env.scoreboard.symbols[m];
      limit = de_ser(m ? 8 : 4, set_db - (m ? 1.5 : 1.0));
      $display("MEASURE %s boundary_ser %0.6f limit %0.6f theory %0.6f at %0.1f dB",
               m ? "8psk" : "qpsk", rate, limit, de_ser(m ? 8 : 4, set_db), set_db);
      if (rate > limit)
        fail($sformatf("%s SER %0.6f above %0.6f", m ? "8PSK" : "QPSK", rate, limit));
    end
  endtask
endclass
