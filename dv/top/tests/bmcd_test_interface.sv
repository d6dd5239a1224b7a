// Request clash tests

// Reads of PLAN_STATUS or INT_STATUS made while waiting for a commit to be rejected
localparam int REJECT_POLLS = 200;

// Slot whose burst is cut at the block of its last symbol, and slot released at the block of
// its start, in different lanes and force words
localparam int FORCE_CUT_SLOT = 5;
localparam int FORCE_RELEASE_SLOT = 40;
localparam int FORCE_LENGTH = 40;
localparam int FORCE_L_TS = 19;

// Terminal-table probes
localparam int TERM_EARLY_SLOT = 7;
localparam int TERM_LATE_SLOT = 45;
localparam int TERM_EARLY_TERMINAL = 300;
localparam int TERM_LATE_TERMINAL = 301;
// About 39 kHz and -29 kHz, so that a burst filtered with the wrong word is not decoded
localparam int TERM_EARLY_WORD = 20000;
localparam int TERM_LATE_WORD = -15000;

// Phase-table probes
localparam int PHASE_OLD_SLOT = 9;
localparam int PHASE_NEW_SLOT = 41;
localparam int PHASE_LENGTH = 40;
localparam int PHASE_OLD_WORD = 16'h2AAA;
localparam int PHASE_NEW_WORD = 16'h1555;
// Window that a rotated tick can reach back from a write's PREADY
localparam int PHASE_REACH = 1280;

// Transfers placed on given edges, and the checks they share
class bmcd_interface_test extends bmcd_test;
  function new(bmcd_env env, string name);
    super.new(env, name);
  endfunction

  // Transfer with its setup phase on an edge, right after the previous one if need be
  task transfer_at(bit write, int address, bit [31:0] data, longint setup_edge,
                   output bmcd_apb_result result);
    if (env.vif.cycle + 1 < setup_edge - 1) env.wait_until(setup_edge);
    env.apb.transfer(write, address, data, 4'hF, result);
    if (result.setup_cycle != setup_edge)
      $fatal(1, "%s: transfer at %04h set up at %0d, not %0d", name, address, result.setup_cycle,
             setup_edge);
  endtask

  task read_at(int address, longint setup_edge, string what, output bit [31:0] data);
    bmcd_apb_result result;
    transfer_at(0, address, 0, setup_edge, result);
    if (result.slverr) fail($sformatf("%s refused", what));
    data = result.data;
  endtask

  function void expect_value(string what, longint value, longint expected);
    $display("INFO %s %0d, expected %0d", what, value, expected);
    if (value != expected) fail($sformatf("%s is %0d, expected %0d", what, value, expected));
  endfunction

  // Register write that must end on an edge, so that its setup comes one cycle before
  task write_ending_at(int address, bit [31:0] data, longint access_edge, string what,
                       output bmcd_apb_result result);
    transfer_at(1, address, data, access_edge - 1, result);
    if (result.slverr) fail($sformatf("%s refused", what));
    if (result.access_cycle != access_edge)
      fail($sformatf("%s ended at edge %0d, not at %0d", what, result.access_cycle, access_edge));
  endtask

  // Table write aimed at an access edge from the wait states that the table showed when idle
  task table_write_ending_at(int address, bit [31:0] data, int waits, longint access_edge,
                             string what, output bmcd_apb_result result);
    transfer_at(1, address, data, access_edge - 1 - waits, result);
    if (result.slverr) fail($sformatf("%s refused", what));
    $display("INFO %s: setup %0d, PREADY %0d after %0d wait states, aimed at %0d", what,
             result.setup_cycle, result.access_cycle, result.waits, access_edge);
    if (result.access_cycle != access_edge)
      fail($sformatf("%s ended at edge %0d, not at the boundary edge %0d", what,
                     result.access_cycle, access_edge));
  endtask

  // Wait states of a table write when nothing else uses the table
  task idle_waits(int address, bit [31:0] data, output int waits);
    bmcd_apb_result result;
    env.apb.transfer(1, address, data, 4'hF, result);
    if (result.slverr) fail($sformatf("write of %04h refused", address));
    waits = result.waits;
    $display("INFO table write at %04h takes %0d wait states when idle", address, waits);
  endtask

  // First tick of unit k of a frame at the beam port, and the edge of its newest sample
  static function longint unit_start(bmcd_frame frame, int k);
    return frame.start + longint'(k) * BMCD_UNIT_CYCLES;
  endfunction

  static function longint tick_edge(bmcd_frame frame, int tick);
    return frame.start + longint'(tick) * BMCD_TICK_CYCLES + BMCD_TICK_POINT;
  endfunction

  // One data burst per listed slot and time slot, other entries empty
  function bmcd_plan_bank probe_plan(int n_ts, int l_ts, int slots[2], int time_slots[2],
                                     int rates[2], int lengths[2], int terminals[2], string label);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    plan = new(n_ts, l_ts);
    foreach (slots[i])
      plan.entry[time_slots[i]][slots[i]] = bmcd_entry::pack(BMCD_TYPE_DATA, rates[i],
                                                              BMCD_MOD_QPSK, lengths[i],
                                                              terminals[i]);
    plan = env.generator.finish(plan, label);
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful)
      $fatal(1, "%s: %s plan rejected by the model", name, label);
    return plan;
  endfunction

  // The record of one planned data burst, or null after a failure
  function bmcd_record record_of(bmcd_frame frame, int t, int s);
    string key;
    bmcd_expect item;
    key = bmcd_scoreboard::key_of(frame.epoch, frame.number, t, s);
    if (!env.scoreboard.expects.exists(key)) begin
      fail($sformatf("burst %s was never planned", key));
      return null;
    end
    item = env.scoreboard.expects[key];
    if (item.count != 1 || item.record == null) begin
      fail($sformatf("burst %s has %0d records", key, item.count));
      return null;
    end
    if (!item.compared) fail($sformatf("record of burst %s was not compared with the model", key));
    return item.record;
  endfunction

  // Symbol errors of one burst against the sent bits
  function int burst_errors(bmcd_frame frame, int t, int s);
    bmcd_expect item;
    int bits;
    int index;
    int wrong;
    bit symbol_wrong;
    item = env.scoreboard.expects[bmcd_scoreboard::key_of(frame.epoch, frame.number, t, s)];
    if (item.burst == null || item.record == null) return -1;
    bits = item.burst.bits_per_symbol();
    index = 0;
    wrong = 0;
    for (int k = 1; k < item.burst.length; k++) begin
      symbol_wrong = 0;
      for (int j = bits - 1; j >= 0; j--) begin
        if ((item.record.llr(index) < 0) != item.burst.bits[k][j]) symbol_wrong = 1;
        index++;
      end
      wrong += symbol_wrong;
    end
    return wrong;
  endfunction

  // A normal record of a clean burst
  function void expect_clean(bmcd_frame frame, int t, int s, string what);
    bmcd_record record;
    int wrong;
    record = record_of(frame, t, s);
    if (record == null) return;
    wrong = burst_errors(frame, t, s);
    $display("INFO %s: frame %0d slot %0d cause %0d, %0d LLRs, %0d symbol errors", what,
             frame.number, s, record.cause, record.llr_count, wrong);
    if (record.cause != BMCD_CAUSE_NONE)
      fail($sformatf("%s: cause %0d, none expected", what, record.cause));
    if (wrong < 0 || wrong > CLEAN_BURST_ERRORS)
      fail($sformatf("%s: %0d symbol errors on a clean burst", what, wrong));
  endfunction

  // A header-only record with a given cause
  function void expect_erased(bmcd_frame frame, int t, int s, int cause, string what);
    bmcd_record record;
    record = record_of(frame, t, s);
    if (record == null) return;
    $display("INFO %s: frame %0d slot %0d cause %0d, %0d beats", what, frame.number, s,
             record.cause, record.beats.size());
    if (record.cause != cause)
      fail($sformatf("%s: cause %0d, %0d expected", what, record.cause, cause));
    if (record.beats.size() != 2 || record.llr_count != 0)
      fail($sformatf("%s: not header-only", what));
  endfunction

  // Frame that starts after a given one, once it has started
  task await_next(bmcd_frame frame);
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    $display("INFO %s at edge %0d", env.schedule.current.describe(), env.vif.cycle + 1);
  endtask

  // Commit a plan whose check must end clear of the coming cutoff, so its frame is known
  task commit_clear(bmcd_plan_bank plan);
    bmcd_check_result result;
    longint cutoff;
    cutoff = env.schedule.current.cutoff();
    if (env.vif.cycle + 1 + 64 * plan.n_ts + CHECK_SLACK + 8 >= cutoff &&
        env.vif.cycle + 1 < cutoff + 8)
      env.wait_until(cutoff + 8);
    env.commit(plan, result);
    if (result == null || !result.passed())
      fail($sformatf("model rejects plan %0d", plan.generation));
  endtask
endclass

// PLAN_COMMIT just outside both bounds around the cutoff, with N_TS changed by the commit
class bmcd_test_iface_cutoff extends bmcd_interface_test;
  // L_TS of the three plans. By default the frame keeps its length while N_TS changes.
  int l_ts[3];

  function new(bmcd_env env);
    int change_length;
    super.new(env, "iface_cutoff");
    if (!$value$plusargs("change_length=%d", change_length)) change_length = 0;
    l_ts = change_length ? '{19, 19, 19} : '{57, 38, 57};
  endfunction

  // Commit ending on an edge, then TAKEN after the cutoff
  task commit_at(bmcd_plan_bank plan, longint access_edge, bit taken, string what);
    bmcd_check_result result;
    bmcd_frame frame;
    bmcd_apb_result access;
    bit [31:0] status;
    frame = env.schedule.current;
    env.wait_until(access_edge - 1);
    env.regs.commit(access);
    if (access.slverr || access.access_cycle != access_edge)
      $fatal(1, "%s: commit %s ended at %0d, PSLVERR %0d", name, what, access.access_cycle,
             access.slverr);
    result = env.schedule.commit(plan, access.access_cycle);
    $display("INFO commit %s: C %0d, N_TS %0d, cutoff %0d, C + 64 N_TS - K = %0d", what,
             access.access_cycle, plan.n_ts, frame.cutoff(),
             access.access_cycle + 64 * plan.n_ts - frame.cutoff());

    // Read back well after the cutoff, where the check has ended either way
    read_at(REG_PLAN_STATUS, frame.cutoff() + 20, "PLAN_STATUS", status);
    expect_value($sformatf("TAKEN after commit %s", what), status[PLAN_TAKEN], taken);
    expect_value($sformatf("LOCKED after commit %s", what), status[PLAN_LOCKED], 1);
    if (!taken) expect_value($sformatf("PENDING after commit %s", what), status[PLAN_PENDING], 1);
    env.schedule.resolve(status[PLAN_TAKEN], $sformatf("frame %0d", frame.number));
  endtask

  // FRAME_ACTIVE early in the current frame
  task check_active(bmcd_plan_bank plan);
    bit [31:0] data;
    read_at(REG_FRAME_ACTIVE, env.schedule.current.start + 10, "FRAME_ACTIVE", data);
    expect_value($sformatf("FRAME_ACTIVE of frame %0d", env.schedule.current.number), data,
                 bmcd_registers::frame_cfg(plan.n_ts, plan.l_ts));
  endtask

  virtual task body();
    bmcd_plan_bank first;
    bmcd_plan_bank second;
    bmcd_plan_bank third;
    bmcd_frame frame;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 2, l_ts[0], 30, 0, 0, 0);
    $display("INFO frames of %0d, %0d and %0d cycles", first.frame_cycles(), 3 * l_ts[1] * 320,
             2 * l_ts[2] * 320);
    start_traffic(first);

    // Commit with C + 64 N_TS on the cutoff, to be taken only at the next one
    second = env.generator.valid_plan(first, 3, l_ts[1], 30, 0, 1, 0);
    write_shadow(second);
    env.apb.write(REG_FRAME_CFG, bmcd_registers::frame_cfg(second.n_ts, second.l_ts));
    frame = env.schedule.current;
    commit_at(second, frame.cutoff() - 64 * second.n_ts, 0, "with C + 64 N_TS = K");
    next_frame();
    check_active(first);
    frame = env.schedule.current;
    read_taken(frame);
    next_frame();
    check_active(second);

    // Commit with C + 64 N_TS + 160 one cycle before the cutoff, to be taken there
    third = env.generator.valid_plan(second, 2, l_ts[2], 30, 0, 1, 0);
    write_shadow(third);
    env.apb.write(REG_FRAME_CFG, bmcd_registers::frame_cfg(third.n_ts, third.l_ts));
    frame = env.schedule.current;
    commit_at(third, frame.cutoff() - 64 * third.n_ts - CHECK_SLACK - 1, 1,
              "with C + 64 N_TS + 160 = K - 1");
    next_frame();
    check_active(third);
    next_frame();
    env.check_counters();

    // Leave out the frame just started, because its time slots of 57 units outlast the drain
    env.finish(env.schedule.current.start - 1, 1);
  endtask

  // TAKEN at the cutoff of a frame whose pending commit passed long before
  task read_taken(bmcd_frame frame);
    bit [31:0] status;
    read_at(REG_PLAN_STATUS, frame.cutoff() + 20, "PLAN_STATUS", status);
    expect_value($sformatf("TAKEN at the cutoff of frame %0d", frame.number), status[PLAN_TAKEN],
                 1);
    env.schedule.resolve(status[PLAN_TAKEN], $sformatf("frame %0d", frame.number));
  endtask
endclass

// Registers and shadow writes on the cycles around the frame start that swaps the banks
class bmcd_test_iface_swap extends bmcd_interface_test;
  bmcd_plan_bank plans[2];

  function new(bmcd_env env);
    super.new(env, "iface_swap");
  endfunction

  // Two plans of different settings and one frame length that may follow each other either way
  function void make_plans();
    bmcd_check_result forward;
    bmcd_check_result back;
    for (int attempt = 0; attempt < 20; attempt++) begin
      plans[0] = env.generator.valid_plan(env.schedule.active, 1, 38, 30, 0, 0, 0);
      plans[1] = env.generator.valid_plan(plans[0], 2, 19, 30, 0, 1, 0);
      forward = bmcd_plan_checker::check(plans[1], plans[0]);
      back = bmcd_plan_checker::check(plans[0], plans[1]);
      if (forward.passed() && back.passed() && !forward.doubtful && !back.doubtful) return;
    end
    $fatal(1, "%s: no pair of plans that alternate", name);
  endfunction

  // First shadow entry that differs between the two plans
  function int differing_entry();
    for (int s = 0; s < BMCD_SLOTS; s++) if (plans[0].entry[0][s] != plans[1].entry[0][s]) return s;
    $fatal(1, "%s: the two plans are equal", name);
    return 0;
  endfunction

  // Probes of one swap at frame start F, from the old to the new plan
  task probe(int kind, longint swap_edge, bmcd_plan_bank old_plan, bmcd_plan_bank new_plan,
             int old_bank, int done_before);
    bit [31:0] data;
    bit [31:0] entry;
    bmcd_apb_result result;
    bit refused;
    int s;
    s = differing_entry();
    case (kind)
      0: begin
        $display("INFO swap at %0d: FRAME_ACTIVE at F - 1, PLAN_STATUS at F + 1, %s", swap_edge,
                 "INT_STATUS at F + 3");
        read_at(REG_FRAME_ACTIVE, swap_edge - 1, "FRAME_ACTIVE", data);
        expect_value("FRAME_ACTIVE at F - 1", data,
                     bmcd_registers::frame_cfg(old_plan.n_ts, old_plan.l_ts));
        read_at(REG_PLAN_STATUS, swap_edge + 1, "PLAN_STATUS", data);
        expect_value("LOCKED at F + 1", data[PLAN_LOCKED], 1);
        expect_value("TAKEN at F + 1", data[PLAN_TAKEN], 1);
        expect_value("ACTIVE_BANK at F + 1", data[PLAN_ACTIVE_BANK], old_bank);
        read_at(REG_INT_STATUS, swap_edge + 3, "INT_STATUS", data);
        expect_value("COMMIT_DONE at F + 3", data[INT_COMMIT_DONE], 1);
      end
      1: begin
        $display("INFO swap at %0d: FRAME_ACTIVE at F + 1, CNT_COMMIT_DONE at F + 3", swap_edge);
        read_at(REG_FRAME_ACTIVE, swap_edge + 1, "FRAME_ACTIVE", data);
        expect_value("FRAME_ACTIVE at F + 1", data,
                     bmcd_registers::frame_cfg(new_plan.n_ts, new_plan.l_ts));
        read_at(REG_CNT_COMMIT_DONE, swap_edge + 3, "CNT_COMMIT_DONE", data);
        expect_value("CNT_COMMIT_DONE at F + 3", data, done_before + 1);
      end
      2: begin
        $display("INFO swap at %0d: PLAN_STATUS at F + 2", swap_edge);
        read_at(REG_PLAN_STATUS, swap_edge + 2, "PLAN_STATUS", data);
        expect_value("LOCKED at F + 2", data[PLAN_LOCKED], 0);
        expect_value("TAKEN at F + 2", data[PLAN_TAKEN], 0);
        expect_value("ACTIVE_BANK at F + 2", data[PLAN_ACTIVE_BANK], 1 - old_bank);
      end
      3: begin
        $display("INFO swap at %0d: INT_STATUS at F + 2", swap_edge);
        read_at(REG_INT_STATUS, swap_edge + 2, "INT_STATUS", data);
        expect_value("COMMIT_DONE at F + 2", data[INT_COMMIT_DONE], 0);
      end
      4: begin
        $display("INFO swap at %0d: CNT_COMMIT_DONE at F + 2", swap_edge);
        read_at(REG_CNT_COMMIT_DONE, swap_edge + 2, "CNT_COMMIT_DONE", data);
        expect_value("CNT_COMMIT_DONE at F + 2", data, done_before);
      end
      5: begin
        // A write that got through would land in one of the banks, so both are checked
        $display("INFO swap at %0d: shadow write at F + 1", swap_edge);
        transfer_at(1, TABLE_PLAN + 4 * s, 32'h0, swap_edge + 1, result);
        expect_value("PSLVERR of a shadow write at F + 1", result.slverr, 1);
        env.regs.read_plan_entry(0, s, entry, refused);
        expect_value("shadow entry after a refused write", entry, old_plan.entry[0][s]);
      end
      6: begin
        $display("INFO swap at %0d: shadow write at F + 2", swap_edge);
        transfer_at(1, TABLE_PLAN + 4 * s, old_plan.entry[0][s], swap_edge + 2, result);
        expect_value("PSLVERR of a shadow write at F + 2", result.slverr, 0);
        env.regs.read_plan_entry(0, s, entry, refused);
        expect_value("shadow entry after the write at F + 2", entry, old_plan.entry[0][s]);
      end
      7: begin
        $display("INFO swap at %0d: FRAME_CFG write at F + 1", swap_edge);
        transfer_at(1, REG_FRAME_CFG, bmcd_registers::frame_cfg(2, 21), swap_edge + 1, result);
        expect_value("PSLVERR of a FRAME_CFG write at F + 1", result.slverr, 1);
        env.apb.read_expect(REG_FRAME_CFG, bmcd_registers::frame_cfg(new_plan.n_ts, new_plan.l_ts),
                            '1, "FRAME_CFG after a refused write");
      end
      default: begin
        $display("INFO swap at %0d: PLAN_COMMIT write at F + 1", swap_edge);
        transfer_at(1, REG_PLAN_COMMIT, 32'h1, swap_edge + 1, result);
        expect_value("PSLVERR of a PLAN_COMMIT write at F + 1", result.slverr, 1);
        read_at(REG_PLAN_STATUS, swap_edge + 3, "PLAN_STATUS", data);
        expect_value("PENDING at F + 3 after a refused commit", data[PLAN_PENDING], 0);
      end
    endcase
  endtask

  virtual task body();
    bmcd_frame frame;
    bmcd_plan_bank old_plan;
    bmcd_plan_bank new_plan;
    longint swap_edge;
    int old_bank;
    int done_before;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    make_plans();
    start_traffic(plans[0]);
    write_shadow(plans[1]);
    commit_clear(plans[1]);
    while (env.schedule.busy()) next_frame();

    // Commit the plan the shadow holds right after each swap, so the next frame start swaps again
    for (int kind = 0; kind < 9; kind++) begin
      frame = env.schedule.current;
      old_plan = env.schedule.active;
      new_plan = (old_plan == plans[0]) ? plans[1] : plans[0];
      env.apb.write(REG_FRAME_CFG, bmcd_registers::frame_cfg(new_plan.n_ts, new_plan.l_ts));
      commit_clear(new_plan);
      if (env.vif.cycle + 1 < frame.cutoff() + 2) env.settle_cutoff();
      if (!env.schedule.current.next_swap) begin
        await_next(frame);
        frame = env.schedule.current;
        env.settle_cutoff();
      end
      env.regs.clear_interrupts();
      old_bank = env.active_bank();
      done_before = env.schedule.commits_done;
      swap_edge = frame.expected_end();
      probe(kind, swap_edge, old_plan, new_plan, old_bank, done_before);
      if (env.schedule.active != new_plan) fail("the model did not swap");
    end
    while (env.schedule.busy()) next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass

// LOCKED against COMMIT_REJECTED, and shadow writes on either side of the rejection
class bmcd_test_iface_reject extends bmcd_interface_test;
  function new(bmcd_env env);
    super.new(env, "iface_reject");
  endfunction

  // Commit the malformed shadow on an edge; returns the access edge
  task commit_bad(bmcd_plan_bank bad, longint access_edge);
    bmcd_apb_result access;
    bmcd_check_result result;
    env.regs.clear_interrupts();
    env.wait_until(access_edge - 1);
    env.regs.commit(access);
    if (access.slverr || access.access_cycle != access_edge)
      $fatal(1, "%s: commit ended at %0d, PSLVERR %0d", name, access.access_cycle, access.slverr);
    result = env.schedule.commit(bad, access.access_cycle);
    if (result.passed()) $fatal(1, "%s: the model passes the malformed plan", name);
  endtask

  // First setup edge, from a given one on and every second edge, at which a register bit has a
  // value. The polls start with the other value.
  task first_seen(int address, int bit_index, bit value, longint from_edge, output longint seen);
    bmcd_apb_result result;
    seen = -1;
    if (env.vif.cycle + 1 < from_edge - 1) env.wait_until(from_edge);
    for (int i = 0; i < REJECT_POLLS; i++) begin
      env.apb.transfer(0, address, 0, 0, result);
      if (i == 0 && result.setup_cycle != from_edge)
        $fatal(1, "%s: first poll set up at %0d, not %0d", name, result.setup_cycle, from_edge);
      if (result.data[bit_index] != value) continue;
      if (i == 0)
        fail($sformatf("bit %0d of %03h already %0d one cycle after the commit", bit_index,
                       address, value));
      seen = result.setup_cycle;
      break;
    end
    if (seen < 0)
      $fatal(1, "%s: bit %0d of %03h never became %0d", name, bit_index, address, value);
    if (address == REG_PLAN_STATUS) begin
      expect_value("PENDING with LOCKED clear", result.data[PLAN_PENDING], 0);
      expect_value("REJECT_CAUSE with LOCKED clear", result.data[12:8], 1 << CAUSE_MALFORMED);
      expect_value("REJECT_ENTRY with LOCKED clear", result.data[26:16], 0);
    end
  endtask

  // Edge of an event from two polls of opposite parity, which must agree
  function longint event_edge(string what, longint odd, longint even);
    $display("INFO %s first seen %0d and %0d cycles after the commit", what, odd, even);
    if (odd - even != 1 && even - odd != 1)
      fail($sformatf("%s: two identical commits give %0d and %0d", what, odd, even));
    return (odd < even) ? odd : even;
  endfunction

  virtual task body();
    bmcd_plan_bank first;
    bmcd_plan_bank bad;
    bmcd_frame frame;
    bmcd_apb_result result;
    bit refused;
    longint base;
    longint seen[4];
    longint rejected;
    longint unlocked;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Stop the scrubber, so that only the checker reads the shadow bank
    env.apb.write(REG_SCRUB_PERIOD, 32'h0);
    first = env.generator.valid_plan(env.schedule.active, 1, 19, 30, 0, 0, 0);
    start_traffic(first);
    bad = shadow_image.copy();
    bad.entry[0][0] = 32'hFC00_0000 | shadow_image.entry[0][0];
    bad = env.generator.finish(bad, "reserved bits");
    env.regs.write_plan_entry(0, 0, bad.entry[0][0], refused);
    if (refused) $fatal(1, "%s: shadow write refused", name);
    frame = env.schedule.current;

    // Poll four identical commits, clear of issue and cutoff, on odd and even cycles
    for (int i = 0; i < 4; i++) begin
      base = frame.start + 800 + 400 * i;
      commit_bad(bad, base);
      first_seen((i < 2) ? REG_INT_STATUS : REG_PLAN_STATUS,
                 (i < 2) ? INT_COMMIT_REJECTED : PLAN_LOCKED, (i < 2) ? 1 : 0, base + 1 + i % 2,
                 seen[i]);
      seen[i] -= base;
    end
    rejected = event_edge("COMMIT_REJECTED", seen[0], seen[1]);
    unlocked = event_edge("LOCKED clear", seen[2], seen[3]);
    expect_value("cycles from COMMIT_REJECTED to LOCKED clear", unlocked - rejected, 0);

    // Write the shadow one cycle before and in the cycle in which the rejection shows
    base = frame.start + 2400;
    commit_bad(bad, base);
    transfer_at(1, TABLE_PLAN, bad.entry[0][0], base + rejected - 1, result);
    expect_value("PSLVERR of a shadow write one cycle before COMMIT_REJECTED", result.slverr, 1);
    base = frame.start + 2800;
    commit_bad(bad, base);
    transfer_at(1, TABLE_PLAN, bad.entry[0][0], base + rejected, result);
    expect_value("PSLVERR of a shadow write in the cycle of COMMIT_REJECTED", result.slverr, 0);
    if (env.schedule.current != frame) fail("the probes ran into the next frame");

    // Repair the shadow and let the traffic run on
    env.regs.write_plan_entry(0, 0, shadow_image.entry[0][0], refused);
    env.regs.clear_interrupts();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass

// SLOT_FORCE_OFF set and cleared on the last edge that reaches block k and on the edge after it
class bmcd_test_iface_force extends bmcd_interface_test;
  function new(bmcd_env env);
    super.new(env, "iface_force");
  endfunction

  // Write one force word on an edge, noted for the model
  task force_word(int word, bit [31:0] value, longint access_edge, string what);
    bmcd_apb_result result;
    write_ending_at(((word < 2) ? REG_SLOT_FORCE_ON : REG_SLOT_FORCE_OFF) + 4 * (word % 2), value,
                    access_edge, what, result);
    env.forced_words[word] = value;
    env.forced_any = 1;
    env.chain.set_force(word, value, result.access_cycle);
    $display("INFO %s: force word %0d = %08h at edge %0d", what, word, value, result.access_cycle);
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frames[2];
    bmcd_frame after;
    int last_block;
    int start_block;
    int offset;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    env.chain.exact_forces = 1;
    plan = probe_plan(2, FORCE_L_TS, '{FORCE_CUT_SLOT, FORCE_RELEASE_SLOT}, '{0, 1}, '{0, 0},
                      '{FORCE_LENGTH, FORCE_LENGTH}, '{100, 101}, "force probes");

    // Find the block of the last on-time sample and the block of the second burst's start
    last_block = ((FORCE_LENGTH - 1) * bmcd_entry::symbol_ticks(0) +
                  bmcd_plan_checker::chain_delay(0)) / BMCD_UNIT_TICKS;
    start_block = plan.slot_ticks() / BMCD_UNIT_TICKS;
    $display("INFO slot %0d loses block %0d, slot %0d regains block %0d", FORCE_CUT_SLOT,
             last_block, FORCE_RELEASE_SLOT, start_block);

    // Keep the released slot off from the start. Its first block then follows zero histories in
    // the block and in the model, which filters idle slots that are not forced off.
    force_word(3, 1 << (FORCE_RELEASE_SLOT - 32), env.vif.cycle + 10, "released slot off");
    start_traffic(plan);

    // Write on start(k + 1) + 115 in one frame and one cycle later in the next
    for (int f = 0; f < 2; f++) begin
      frames[f] = env.schedule.current;
      offset = 115 + f;
      force_word(3, 1 << (FORCE_RELEASE_SLOT - 32), unit_start(frames[f], 10) + FORCE_PHASE,
                 "idle slot off");
      force_word(2, 1 << FORCE_CUT_SLOT, unit_start(frames[f], last_block + 1) + offset,
                 $sformatf("cut at start(k + 1) + %0d", offset));
      force_word(3, 0, unit_start(frames[f], start_block + 1) + offset,
                 $sformatf("release at start(k + 1) + %0d", offset));
      force_word(2, 0, unit_start(frames[f], last_block + 12) + FORCE_PHASE, "idle slot on");
      next_frame();
    end
    after = env.schedule.current;
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // Check that the first write of each pair reaches block k and the second does not
    expect_erased(frames[0], 0, FORCE_CUT_SLOT, BMCD_CAUSE_RELOCK, "cut before the last symbol");
    expect_clean(frames[0], 1, FORCE_RELEASE_SLOT, "released for its start block");
    expect_clean(frames[1], 0, FORCE_CUT_SLOT, "cut after the last symbol");
    expect_erased(frames[1], 1, FORCE_RELEASE_SLOT, BMCD_CAUSE_PLAN_ERROR,
                  "released after its start block");
    expect_clean(after, 0, FORCE_CUT_SLOT, "cut slot in the frame after the probes");
    expect_clean(after, 1, FORCE_RELEASE_SLOT, "released slot in the frame after the probes");
  endtask
endclass

// Terminal-table writes on the last edge that the lookup of a burst uses and on the edge after
class bmcd_test_iface_terminal extends bmcd_interface_test;
  function new(bmcd_env env);
    super.new(env, "iface_terminal");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    bmcd_frame probed;
    bmcd_apb_result result;
    longint issue_point;
    int waits;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Stop the scrubber, so that only lookups meet the writes
    env.apb.write(REG_SCRUB_PERIOD, 32'h0);
    plan = probe_plan(2, 19, '{TERM_EARLY_SLOT, TERM_LATE_SLOT}, '{0, 1}, '{2, 2}, '{16, 16},
                      '{TERM_EARLY_TERMINAL, TERM_LATE_TERMINAL}, "terminal probes");
    start_traffic(plan);
    idle_waits(TABLE_TERM + 4 * TERM_EARLY_TERMINAL, 0, waits);
    frame = env.schedule.current;

    // Put the next frame's beam on the new word of the early write
    env.terminal_words[TERM_EARLY_TERMINAL] = TERM_EARLY_WORD;
    issue_point = frame.cutoff();
    table_write_ending_at(TABLE_TERM + 4 * TERM_EARLY_TERMINAL, 32'(TERM_EARLY_WORD) & 32'hFFFF,
                          waits, issue_point + 8 + TERM_EARLY_SLOT, "write with C = p + 8 + s",
                          result);
    env.chain.write_terminal(TERM_EARLY_TERMINAL, TERM_EARLY_WORD, result.access_cycle);

    // Set up the late write one cycle after a write that ends on p + 8 + s. The lookup in
    // p + 7 + s can hold it, and only the frame after uses it.
    await_next(frame);
    probed = env.schedule.current;
    issue_point = unit_start(probed, ISSUE_OFFSET);
    transfer_at(1, TABLE_TERM + 4 * TERM_LATE_TERMINAL, 32'(TERM_LATE_WORD) & 32'hFFFF,
                issue_point + 8 + TERM_LATE_SLOT - waits, result);
    $display("INFO write set up one cycle after the bound: PREADY at p + %0d + s, %0d wait states",
             result.access_cycle - issue_point - TERM_LATE_SLOT, result.waits);
    if (result.slverr) fail("late terminal write refused");
    if (result.access_cycle <= issue_point + 8 + TERM_LATE_SLOT)
      fail("late terminal write ended on or before p + 8 + s");
    env.chain.write_terminal(TERM_LATE_TERMINAL, TERM_LATE_WORD, result.access_cycle);
    env.terminal_words[TERM_LATE_TERMINAL] = TERM_LATE_WORD;
    next_frame();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    expect_clean(probed, 0, TERM_EARLY_SLOT, "new word used");
    expect_clean(probed, 1, TERM_LATE_SLOT, "old word used");
    check_clean_errors();
  endtask
endclass

// Slot phase writes on the two bounds around the ticks of a burst
class bmcd_test_iface_phase extends bmcd_interface_test;
  function new(bmcd_env env);
    super.new(env, "iface_phase");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    bmcd_apb_result result;
    int waits;
    int last_tick;
    int switch_tick;
    int symbol;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = probe_plan(2, 19, '{PHASE_OLD_SLOT, PHASE_NEW_SLOT}, '{0, 1}, '{0, 0},
                      '{PHASE_LENGTH, PHASE_LENGTH}, '{400, 401}, "phase probes");

    // Find the last raw tick that the first record uses and the switch tick of the second
    symbol = bmcd_entry::symbol_ticks(0);
    last_tick = (PHASE_LENGTH - 1) * symbol + 16 * symbol + bmcd_plan_checker::chain_delay(0);
    switch_tick = plan.slot_ticks() - (8 * symbol + bmcd_plan_checker::chain_delay(0) - 24);
    $display("INFO slot %0d uses raw ticks up to %0d, slot %0d from %0d", PHASE_OLD_SLOT, last_tick,
             PHASE_NEW_SLOT, switch_tick);
    start_traffic(plan);
    idle_waits(TABLE_PHASE + 4 * PHASE_OLD_SLOT, 0, waits);
    next_frame();
    frame = env.schedule.current;

    // Write just inside the new-word bound of one slot and the old-word bound of the other
    table_write_ending_at(TABLE_PHASE + 4 * PHASE_NEW_SLOT, PHASE_NEW_WORD, waits,
                          tick_edge(frame, switch_tick) - 1,
                          "write one cycle before the switch tick", result);
    env.chain.write_phase(PHASE_NEW_SLOT, PHASE_NEW_WORD, result.access_cycle);
    table_write_ending_at(TABLE_PHASE + 4 * PHASE_OLD_SLOT, PHASE_OLD_WORD, waits,
                          tick_edge(frame, last_tick) + PHASE_REACH,
                          "write 1,280 cycles after the last used tick", result);
    env.chain.write_phase(PHASE_OLD_SLOT, PHASE_OLD_WORD, result.access_cycle);
    next_frame();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    expect_clean(frame, 0, PHASE_OLD_SLOT, "old word up to the bound");
    expect_clean(frame, 1, PHASE_NEW_SLOT, "new word from the bound");
    check_clean_errors();
  endtask
endclass
