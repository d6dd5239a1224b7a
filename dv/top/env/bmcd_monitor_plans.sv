// Monitor bursts in traffic plans

// Monitor and report registers
localparam int REG_TMON_SIGNAL_LEVEL = 'h400;
localparam int REG_TMON_UW_THRESHOLD = 'h404;
localparam int REG_RPT_PERIOD_FRAMES = 'h408;
localparam int REG_TMON_MEASURED = 'h440;
localparam int REG_TMON_NO_MONITOR = 'h444;
localparam int REG_TMON_NO_SIGNAL = 'h448;
localparam int REG_TMON_OUTSIDE = 'h44C;
localparam int REG_TMON_LOST = 'h450;
localparam int REG_RPT_DROPPED = 'h454;
localparam int REG_RPT_LATE = 'h458;
localparam int REG_RPT_LOST = 'h45C;

class bmcd_monitor_plans;
  // Terminals of monitor bursts, few enough that a period averages several bursts of each
  static int first_terminal = 3000;
  static int terminals = 12;

  // Monitor bursts a traffic test mixes in, none unless the run asks
  static function int wanted();
    int count;
    if (!$value$plusargs("monitors=%d", count)) count = 0;
    return count;
  endfunction

  // Monitor bursts of 128 symbols, or as long as the time slot holds
  static function int length_for(bmcd_plan_bank plan, int rate);
    return (plan.capacity(rate) > 128) ? 128 : plan.capacity(rate);
  endfunction

  // Turn data bursts into synchronization and acquisition bursts while the checker passes
  static function int mix(bmcd_plan_bank plan, bmcd_plan_bank active, int wanted,
                          int acquisition_percent = 30);
    bmcd_check_result result;
    bit [31:0] saved;
    int t;
    int s;
    int kind;
    int rate;
    int placed;
    placed = 0;
    for (int tries = 0; tries < 40 * wanted && placed < wanted; tries++) begin
      t = $urandom % plan.n_ts;
      s = $urandom % BMCD_SLOTS;
      saved = plan.entry[t][s];
      if (bmcd_entry::kind(saved) != BMCD_TYPE_DATA) continue;
      rate = bmcd_entry::rate(saved);
      kind = (($urandom % 100) < acquisition_percent) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC;
      plan.entry[t][s] = bmcd_entry::pack(kind, rate, BMCD_MOD_QPSK, length_for(plan, rate),
                                          first_terminal + $urandom % terminals);
      result = bmcd_plan_checker::check(plan, active);
      if (!result.passed() || result.doubtful) plan.entry[t][s] = saved;
      else placed++;
    end
    return placed;
  endfunction

  // One synchronization burst on a silent carrier, to be missed with cause no signal
  static function bit place_silent(bmcd_plan_bank plan, bmcd_plan_bank active,
                                   bit silent[BMCD_SLOTS]);
    bmcd_check_result result;
    bit [31:0] saved;
    int rate;
    for (int t = 0; t < plan.n_ts; t++)
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      saved = plan.entry[t][s];
      if (!silent[s] || bmcd_entry::kind(saved) != BMCD_TYPE_DATA) continue;
      rate = bmcd_entry::rate(saved);
      plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_SYNC, rate, BMCD_MOD_QPSK,
                                          length_for(plan, rate), first_terminal + terminals);
      result = bmcd_plan_checker::check(plan, active);
      if (result.passed() && !result.doubtful) return 1;
      plan.entry[t][s] = saved;
    end
    return 0;
  endfunction
endclass
