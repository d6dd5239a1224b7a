// Plan smoke bench

module tb_bmcd_plan;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam int WATCHDOG = 3_000_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        frame_strobe;
  logic        auto_strobe = 1'b0;
  logic        manual_strobe = 1'b0;
  logic        tick_last;
  logic [25:0] tick_tag;
  logic        desc_valid;
  logic [67:0] desc;
  logic        frame_relock;
  logic [17:0] frame_ticks;
  logic [63:0] plan_slot_enable;
  logic [ 5:0] cfg_n_ts = 6'd16;
  logic [ 9:0] cfg_l_ts = 10'd64;
  logic        commit_request = 1'b0;
  logic        shadow_bank;
  logic        issue_bank;
  logic        issue_req;
  logic [10:0] issue_address;
  logic [31:0] issue_data;
  logic        issue_error;
  logic        check_req;
  logic [10:0] check_address;
  logic        check_grant;
  logic [31:0] check_data;
  logic        check_error;
  logic        status_pending;
  logic        status_passed;
  logic        status_locked;
  logic        status_taken;
  logic        status_erasing;
  logic        status_time_locked;
  logic        status_missed;
  logic [ 7:0] status_frame;
  logic [ 4:0] status_ts;
  logic [ 5:0] status_n_ts;
  logic [ 9:0] status_l_ts;
  logic [ 4:0] status_reject_cause;
  logic [10:0] status_reject_entry;
  logic        event_missing;
  logic        event_early;
  logic        event_late;
  logic        event_commit_done;
  logic        event_commit_rejected;
  logic        event_descriptor;
  logic        event_erasure;

  always #1 clk = ~clk;

  bmcd_plan #(
      .BUILD_A(0)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_strobe         (frame_strobe),
      .tick_last            (tick_last),
      .tick_tag             (tick_tag),
      .desc_valid           (desc_valid),
      .desc                 (desc),
      .frame_relock         (frame_relock),
      .frame_ticks          (frame_ticks),
      .plan_slot_enable     (plan_slot_enable),
      .cfg_n_ts             (cfg_n_ts),
      .cfg_l_ts             (cfg_l_ts),
      .commit_request       (commit_request),
      .shadow_bank          (shadow_bank),
      .issue_bank           (issue_bank),
      .issue_req            (issue_req),
      .issue_address        (issue_address),
      .issue_data           (issue_data),
      .issue_error          (issue_error),
      .check_req            (check_req),
      .check_address        (check_address),
      .check_grant          (check_grant),
      .check_data           (check_data),
      .check_error          (check_error),
      .status_pending       (status_pending),
      .status_passed        (status_passed),
      .status_locked        (status_locked),
      .status_taken         (status_taken),
      .status_erasing       (status_erasing),
      .status_time_locked   (status_time_locked),
      .status_missed        (status_missed),
      .status_frame         (status_frame),
      .status_ts            (status_ts),
      .status_n_ts          (status_n_ts),
      .status_l_ts          (status_l_ts),
      .status_reject_cause  (status_reject_cause),
      .status_reject_entry  (status_reject_entry),
      .event_missing        (event_missing),
      .event_early          (event_early),
      .event_late           (event_late),
      .event_commit_done    (event_commit_done),
      .event_commit_rejected(event_commit_rejected),
      .event_descriptor     (event_descriptor),
      .event_erasure        (event_erasure)
  );

  // Plan banks with a three-cycle read
  logic [31:0] bank      [2] [2048];
  logic        bank_bad  [2] [2048];
  logic [32:0] issue_pipe[3];
  logic [32:0] check_pipe[3];

  assign check_grant = check_req & ($urandom_range(3) != 0);
  assign issue_data  = issue_pipe[2][31:0];
  assign issue_error = issue_pipe[2][32];
  assign check_data  = check_pipe[2][31:0];
  assign check_error = check_pipe[2][32];

  always_ff @(posedge clk) begin
    issue_pipe[0] <= issue_req ? {bank_bad[issue_bank][issue_address], bank[issue_bank][issue_address]} : 33'h0;
    check_pipe[0] <= (check_req & check_grant) ?
        {bank_bad[shadow_bank][check_address], bank[shadow_bank][check_address]} : 33'h0;
    for (int stage = 1; stage < 3; stage++) begin
      issue_pipe[stage] <= issue_pipe[stage-1];
      check_pipe[stage] <= check_pipe[stage-1];
    end
  end

  // Entry helpers
  function automatic logic [31:0] entry(int kind, int rate, int modulation, int length,
                                        int terminal);
    return 32'(kind) | (32'(rate) << 2) | (32'(modulation) << 4) | (32'(length - 1) << 6) |
        (32'(terminal) << 14);
  endfunction

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  // Behavioural time base, from the strobes the bench sends
  int   model_index = -1;
  int   model_frame = -1;
  int   model_n = 16;
  int   model_l = 64;
  int   next_n = 16;
  int   next_l = 64;
  logic model_swap = 1'b0;

  function automatic int frame_cycles(int n, int l);
    return 320 * n * l;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_strobe || (model_index >= 0 && model_index + 1 == frame_cycles(
              model_n, model_l
          ))) begin
        model_index <= 0;
        model_frame <= model_frame + 1;
        if (model_swap) begin
          model_n <= next_n;
          model_l <= next_l;
          model_swap <= 1'b0;
        end
      end else if (model_index >= 0) begin
        model_index <= model_index + 1;
      end
    end
  end

  // Check ticks against the model
  int ticks_seen = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      automatic
      int
      index = frame_strobe ? 0 : ((model_index >= 0 && model_index + 1 == frame_cycles(
          model_n, model_l
      )) ? 0 : (model_index >= 0 ? model_index + 1 : -1));
      automatic logic expected = index >= 0 && (index % 40) == 31;
      if (tick_last !== expected) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR: cycle %0d tick_last %b expected %b index %0d",
              cycle,
              tick_last,
              expected,
              index
          );
      end
      if (tick_last && expected) begin
        automatic
        int
        frame_number = frame_strobe ? model_frame + 1 :
            ((index == 31 && model_index + 1 != 31) ? model_frame : model_frame);
        ticks_seen++;
        if (tick_tag[17:0] !== 18'((index - 31) / 40) || tick_tag[25:18] !== 8'(frame_number)) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR: cycle %0d tag %h expected frame %0d tick %0d",
                cycle,
                tick_tag,
                frame_number,
                (index - 31) / 40
            );
        end
      end
    end
  end

  // Descriptor log per frame, time slot and slot
  int desc_count[int];
  int desc_relock = 0;
  int desc_total = 0;
  logic [67:0] desc_last[int];

  function automatic int key(int frame_number, int ts, int slot);
    return (frame_number << 11) | (ts << 6) | slot;
  endfunction

  always @(posedge clk) begin
    if (desc_valid) begin
      automatic
      int
      k = key(
          desc[BMCD_DESC_FRAME_LSB+:8], desc[BMCD_DESC_TS_LSB+:5], desc[BMCD_DESC_SLOT_LSB+:6]
      );
      desc_total++;
      if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK]) desc_relock++;
      if (desc_count.exists(k)) desc_count[k]++;
      else desc_count[k] = 1;
      desc_last[k] = desc;
    end
  end

  // Expected descriptors of one frame under one plan
  task automatic check_frame(int frame_number, logic [31:0] plan[2048], int n, int l,
                             bit timing_free, bit erased);
    int planned = 0;
    for (int ts = 0; ts < n; ts++) begin
      for (int slot = 0; slot < 64; slot++) begin
        automatic int k = key(frame_number & 255, ts, slot);
        automatic logic [31:0] e = plan[ts*64+slot];
        if (e[1:0] != 0) begin
          planned++;
          if (!desc_count.exists(k) || desc_count[k] != 1) begin
            errors++;
            if (errors < 20)
              $display(
                  "ERROR: frame %0d ts %0d slot %0d descriptors %0d, expected 1",
                  frame_number,
                  ts,
                  slot,
                  desc_count.exists(
                      k
                  ) ? desc_count[k] : 0
              );
          end else begin
            automatic logic [67:0] d = desc_last[k];
            if (d[1:0] != e[1:0] || d[3:2] != e[3:2] || d[5:4] != e[5:4] ||
                d[BMCD_DESC_LEN_LSB+:9] != 9'(e[13:6] + 1) || d[BMCD_DESC_TERMINAL_LSB+:12] != e[25:14] ||
                d[BMCD_DESC_START_LSB+:18] != 18'(8 * l * ts)) begin
              errors++;
              if (errors < 20)
                $display(
                    "ERROR: frame %0d ts %0d slot %0d descriptor %h fields wrong",
                    frame_number,
                    ts,
                    slot,
                    d
                );
            end
            if (!erased && d[BMCD_DESC_FLAGS_LSB+:4] != 0) begin
              errors++;
              if (errors < 20)
                $display(
                    "ERROR: frame %0d ts %0d slot %0d unexpected flags %h",
                    frame_number,
                    ts,
                    slot,
                    d[BMCD_DESC_FLAGS_LSB+:4]
                );
            end
          end
        end else if (desc_count.exists(k)) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR: frame %0d ts %0d slot %0d descriptor for an empty entry",
                frame_number,
                ts,
                slot
            );
        end
      end
    end
    $display("INFO: frame %0d checked, %0d planned bursts", frame_number, planned);
  endtask

  // Write a plan to the shadow bank
  logic [31:0] plan_a[2048];
  logic [31:0] plan_b[2048];
  logic [31:0] plan_c[2048];

  task automatic load_shadow(logic [31:0] plan[2048]);
    for (int i = 0; i < 2048; i++) begin
      bank[shadow_bank][i] = plan[i];
      bank_bad[shadow_bank][i] = 1'b0;
    end
  endtask

  // Rate guard from the old burst's last on-time symbol, as the slot processing rules give it
  function automatic int guard_ticks(int old_rate, bit old_acq, int new_rate);
    int filter[3];
    int old_period;
    int new_period;
    int lead;
    filter[0] = BMCD_CHAIN_DELAY_4096 - 12;
    filter[1] = BMCD_CHAIN_DELAY_2048 - 12;
    filter[2] = BMCD_CHAIN_DELAY_1024 - 12;
    old_period = 2 << old_rate;
    new_period = 2 << new_rate;
    lead = 8;
    return (old_acq ? 8 : 16) * old_period + filter[old_rate] + 13 + lead * new_period +
        8 * ((filter[new_rate] - 12 + 7) / 8);
  endfunction

  task automatic commit(int n, int l, output logic passed, output logic [4:0] cause);
    cfg_n_ts = 6'(n);
    cfg_l_ts = 10'(l);
    @(posedge clk);
    commit_request <= 1'b1;
    @(posedge clk);
    commit_request <= 1'b0;
    passed = 1'b0;
    cause  = 5'd0;
    forever begin
      @(posedge clk);
      if (event_commit_rejected) begin
        cause = status_reject_cause;
        break;
      end
      if (status_passed) begin
        passed = 1'b1;
        break;
      end
    end
  endtask

  // Strobe generator following the model
  logic strobe_auto = 1'b1;
  always @(posedge clk) begin
    auto_strobe <= strobe_auto && model_index >= 0 &&
        model_index + 2 == frame_cycles(model_n, model_l);
  end
  assign frame_strobe = auto_strobe | manual_strobe;

  task automatic wait_frame_start();
    do @(posedge clk); while (model_index != 0);
  endtask

  task automatic wait_index(int index);
    do @(posedge clk); while (model_index != index);
  endtask

  // Random plan with at most three monitor bursts per time slot
  task automatic random_plan(output logic [31:0] plan[2048], input int n, input int l,
                             input int rate);
    for (int ts = 0; ts < 32; ts++) begin
      int monitors = 0;
      for (int slot = 0; slot < 64; slot++) begin
        int kind = $urandom_range(3);
        int capacity = l << (2 - rate);
        int length = $urandom_range(1, capacity - 8 > 256 ? 256 : capacity - 8);
        if (ts >= n || $urandom_range(3) == 0) kind = 0;
        if (kind >= 2) begin
          if (monitors >= 3 || (ts % 2) == 1) kind = 1;
          else monitors++;
        end
        plan[ts*64+slot] = kind == 0 ? 32'h0 :
            entry(kind, rate, $urandom_range(1), length, $urandom_range(4095));
      end
    end
  endtask

  logic       passed;
  logic [4:0] cause;
  int         frame_under_a;

  initial begin
    $display("INFO: plan smoke bench starting");
    for (int b = 0; b < 2; b++)
    for (int i = 0; i < 2048; i++) begin
      bank[b][i] = 32'h0;
      bank_bad[b][i] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // First strobe, by hand
    manual_strobe <= 1'b1;
    @(posedge clk);
    manual_strobe <= 1'b0;
    $display("INFO: first strobe sent");

    // Commit plan A with N_TS 3, L_TS 19 in frame 0
    random_plan(plan_a, 3, 19, 0);
    load_shadow(plan_a);
    commit(3, 19, passed, cause);
    if (!passed) begin
      errors++;
      $display("ERROR: plan A rejected, cause %b", cause);
    end
    next_n = 3;
    next_l = 19;
    model_swap = 1'b1;
    wait_frame_start();
    $display("INFO: frame %0d starts under plan A, active bank %0d", model_frame, ~shadow_bank);
    frame_under_a = model_frame;
    if (status_n_ts != 3 || status_l_ts != 19) begin
      errors++;
      $display("ERROR: active settings %0d %0d", status_n_ts, status_l_ts);
    end

    // Let plan A repeat for three frames
    repeat (3) wait_frame_start();
    for (int f = frame_under_a; f < frame_under_a + 3; f++) check_frame(f, plan_a, 3, 19, 0, 0);

    // Commit plan B late in a frame
    random_plan(plan_b, 3, 19, 0);
    plan_b[2*64+63] = entry(2, 0, 0, 20, 63);
    load_shadow(plan_b);
    wait_index(frame_cycles(3, 19) - 19 * 320 + 400);
    commit(3, 19, passed, cause);
    if (!passed) begin
      errors++;
      $display("ERROR: plan B rejected, cause %b", cause);
    end
    $display("INFO: plan B committed after the cutoff of frame %0d", model_frame);
    wait_frame_start();
    if (status_taken || shadow_bank == issue_bank) begin
      errors++;
      $display("ERROR: plan B taken at the wrong cutoff");
    end
    wait_frame_start();
    $display("INFO: frame %0d starts under plan B", model_frame);
    begin
      int first_b;
      first_b = model_frame;
      repeat (2) wait_frame_start();
      check_frame(first_b - 1, plan_a, 3, 19, 0, 0);
      check_frame(first_b, plan_b, 3, 19, 0, 0);
      check_frame(first_b + 1, plan_b, 3, 19, 0, 0);
    end

    // Overloaded plan is rejected
    plan_c = plan_b;
    for (int slot = 0; slot < 9; slot++) plan_c[1*64+slot] = entry(2, 0, 0, 16, slot);
    load_shadow(plan_c);
    commit(3, 19, passed, cause);
    if (passed || !cause[2]) begin
      errors++;
      $display("ERROR: overload not rejected, cause %b", cause);
    end else $display("INFO: overload rejected, cause %b entry %0d", cause, status_reject_entry);

    // Malformed entry is rejected
    plan_c = plan_b;
    plan_c[2*64+5] = entry(1, 3, 0, 10, 1);
    load_shadow(plan_c);
    commit(3, 19, passed, cause);
    if (passed || !cause[0] || status_reject_entry != 2 * 64 + 5) begin
      errors++;
      $display("ERROR: malformed entry not rejected, cause %b entry %0d", cause,
               status_reject_entry);
    end else $display("INFO: malformed entry rejected at entry %0d", status_reject_entry);

    // Rate change without guard is rejected
    plan_c = plan_b;
    plan_c[0*64+7] = entry(1, 0, 0, 76, 3);
    plan_c[1*64+7] = entry(1, 2, 0, 5, 3);
    load_shadow(plan_c);
    commit(3, 19, passed, cause);
    if (passed || !cause[3]) begin
      errors++;
      $display("ERROR: rate change not rejected, cause %b", cause);
    end else $display("INFO: rate change without guard rejected");

    // Cross-edge overload against the active plan is rejected
    for (int i = 0; i < 2048; i++) plan_c[i] = 32'h0;
    for (int slot = 0; slot < 8; slot++) plan_c[0*64+slot] = entry(2, 0, 0, 16, slot);
    load_shadow(plan_c);
    commit(3, 19, passed, cause);
    if (passed || !cause[2]) begin
      errors++;
      $display("ERROR: cross-edge overload not rejected, cause %b", cause);
    end else $display("INFO: eight monitor bursts in time slot 0 rejected against plan B");

    // Early strobe re-locks, every planned burst keeps one descriptor
    load_shadow(plan_b);
    wait_frame_start();
    begin
      int cut_frame;
      cut_frame = model_frame;
      wait_index(19 * 320 + 5000);
      manual_strobe <= 1'b1;
      @(posedge clk);
      manual_strobe <= 1'b0;
      $display("INFO: early strobe in frame %0d", cut_frame);
      repeat (3) wait_frame_start();
      check_frame(cut_frame, plan_b, 3, 19, 0, 1);
      check_frame(cut_frame + 1, plan_b, 3, 19, 0, 1);
      check_frame(cut_frame + 2, plan_b, 3, 19, 0, 0);
      $display("MEASURE relock_erasures %0d", desc_relock);
    end

    // Rate guard at its boundary, old burst at 4.096 and new one at 1.024 Msymbol/s
    for (int length = 51; length >= 50; length--) begin
      int last_symbol;
      int need;
      bit allowed;
      last_symbol = 2 * (length - 1);
      need = guard_ticks(0, 0, 2);
      allowed = (2 * 19 * 8 - last_symbol) >= need;
      for (int i = 0; i < 2048; i++) plan_c[i] = 32'h0;
      plan_c[0*64+9] = entry(1, 0, 0, length, 9);
      plan_c[2*64+9] = entry(1, 2, 0, 5, 9);
      load_shadow(plan_c);
      commit(4, 19, passed, cause);
      if (passed != allowed || (!allowed && !cause[3])) begin
        errors++;
        $display("ERROR: length %0d with guard %0d ticks: passed %0d cause %b", length, need,
                 passed, cause);
      end else
        $display("INFO: rate guard of %0d ticks, length %0d %s", need, length,
                 passed ? "passes" : "rejected");
    end

    $display("MEASURE ticks %0d", ticks_seen);
    $display("MEASURE descriptors %0d", desc_total);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

bind bmcd_plan bmcd_plan_checker plan_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .cutoff     (cutoff),
    .shadow_bank(shadow_bank),
    .issue_bank (issue_bank),
    .pending    (pending_reg),
    .taken      (taken_reg),
    .desc_valid (desc_valid),
    .desc       (desc)
);
