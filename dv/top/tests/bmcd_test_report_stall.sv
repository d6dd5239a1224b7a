// Report queue under formatter backpressure

// Each of eight time slots holds as many synchronization bursts as the plan checker passes, each
// from its own terminal, so every one-frame period drains 32 reports into a formatter that is
// ready a quarter of the time. The queue fills, the hold rule stops the drain, and reports read
// after a low cycle are dropped.
class bmcd_test_report_stall extends bmcd_test_monitor_base;
  function new(bmcd_env env);
    super.new(env, "report_stall");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    env.settings.esn0_db = 15.0;
    env.report_scoreboard.drops_allowed = 1;
    plan = monitor_plan(8, 40, 0, BMCD_TYPE_SYNC, 128, 1, 1000);
    $display("INFO %s, %0d synchronization bursts a frame", plan.describe(), plan.bursts(
             BMCD_TYPE_SYNC));
    run_plan(plan, 3);

    // The run must reach both the hold rule and the drop rule
    if (env.report_scoreboard.model.holds == 0) fail("the hold rule never stopped a drain");
    if (env.report_scoreboard.drops_compared == 0) fail("no report was dropped");
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not judged", env.report_scoreboard.total_uncompared()));
  endtask
endclass
