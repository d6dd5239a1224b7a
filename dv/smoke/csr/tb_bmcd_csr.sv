// Registers smoke bench

module tb_bmcd_csr;

  localparam int WATCHDOG = 400_000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         PSEL = 1'b0;
  logic         PENABLE = 1'b0;
  logic         PWRITE = 1'b0;
  logic [ 15:0] PADDR = 16'h0;
  logic [ 31:0] PWDATA = 32'h0;
  logic [  3:0] PSTRB = 4'h0;
  logic [  2:0] PPROT = 3'h0;
  logic         PREADY;
  logic [ 31:0] PRDATA;
  logic         PSLVERR;
  logic         irq;
  logic         cfg_dc_enable;
  logic [  4:0] cfg_dc_shift;
  logic [ 15:0] cfg_gain;
  logic [  5:0] cfg_sat_threshold;
  logic [  4:0] cfg_power_window;
  logic         cfg_power_restart;
  logic         stat_clear_in_saturated;
  logic         stat_clear_out_saturated;
  logic         stat_clear_beam_gaps;
  logic [ 63:0] plan_slot_enable = 64'h0;
  logic [ 63:0] slot_enable;
  logic         coef_req = 1'b0;
  logic [  4:0] coef_branch = 5'd0;
  logic [255:0] coef_row;
  logic         coef_error;
  logic         term_req = 1'b0;
  logic [ 11:0] term_index = 12'd0;
  logic [ 15:0] term_freq;
  logic         term_error;
  logic         phase_req = 1'b0;
  logic [  5:0] phase_slot = 6'd0;
  logic [ 15:0] phase_word;
  logic [  5:0] cfg_n_ts;
  logic [  9:0] cfg_l_ts;
  logic         commit_request;
  logic         shadow_bank = 1'b1;
  logic         issue_bank = 1'b0;
  logic         issue_req = 1'b0;
  logic [ 10:0] issue_address = 11'd0;
  logic [ 31:0] issue_data;
  logic         issue_error;
  logic         check_req = 1'b0;
  logic [ 10:0] check_address = 11'd0;
  logic         check_grant;
  logic [ 31:0] check_data;
  logic         check_error;
  logic         status_locked = 1'b0;
  logic         event_descriptor = 1'b0;
  logic [  4:0] cfg_half_window;
  logic [ 11:0] cfg_llr_scale;
  logic [  7:0] cfg_esn0_threshold;
  logic [  8:0] cfg_soft_sat_threshold;
  logic [ 15:0] cfg_signal_level;
  logic [  5:0] cfg_uw_threshold;
  logic [  7:0] cfg_period_frames;
  logic [ 31:0] unit_stat                [18];
  wire  [ 17:0] unit_clear;
  logic         soft_drop_event = 1'b0;
  logic         report_drop_event = 1'b0;

  always #1 clk = ~clk;

  bmcd_csr dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .PSEL                      (PSEL),
      .PENABLE                   (PENABLE),
      .PWRITE                    (PWRITE),
      .PADDR                     (PADDR),
      .PWDATA                    (PWDATA),
      .PSTRB                     (PSTRB),
      .PPROT                     (PPROT),
      .PREADY                    (PREADY),
      .PRDATA                    (PRDATA),
      .PSLVERR                   (PSLVERR),
      .irq                       (irq),
      .cfg_dc_enable             (cfg_dc_enable),
      .cfg_dc_shift              (cfg_dc_shift),
      .cfg_gain                  (cfg_gain),
      .cfg_sat_threshold         (cfg_sat_threshold),
      .cfg_power_window          (cfg_power_window),
      .cfg_power_restart         (cfg_power_restart),
      .stat_clear_in_saturated   (stat_clear_in_saturated),
      .stat_clear_out_saturated  (stat_clear_out_saturated),
      .stat_clear_beam_gaps      (stat_clear_beam_gaps),
      .stat_in_saturated         (32'd11),
      .stat_out_saturated        (32'd12),
      .stat_beam_gaps            (32'd13),
      .stat_power                (23'd14),
      .stat_peak                 (23'd15),
      .plan_slot_enable          (plan_slot_enable),
      .slot_enable               (slot_enable),
      .coef_req                  (coef_req),
      .coef_branch               (coef_branch),
      .coef_row                  (coef_row),
      .coef_error                (coef_error),
      .term_req                  (term_req),
      .term_index                (term_index),
      .term_freq                 (term_freq),
      .term_error                (term_error),
      .phase_req                 (phase_req),
      .phase_slot                (phase_slot),
      .phase_word                (phase_word),
      .cfg_n_ts                  (cfg_n_ts),
      .cfg_l_ts                  (cfg_l_ts),
      .commit_request            (commit_request),
      .shadow_bank               (shadow_bank),
      .issue_bank                (issue_bank),
      .issue_req                 (issue_req),
      .issue_address             (issue_address),
      .issue_data                (issue_data),
      .issue_error               (issue_error),
      .check_req                 (check_req),
      .check_address             (check_address),
      .check_grant               (check_grant),
      .check_data                (check_data),
      .check_error               (check_error),
      .status_pending            (status_locked),
      .status_passed             (1'b0),
      .status_locked             (status_locked),
      .status_taken              (1'b0),
      .status_erasing            (1'b0),
      .status_time_locked        (1'b0),
      .status_missed             (1'b0),
      .status_frame              (8'd0),
      .status_ts                 (5'd0),
      .status_n_ts               (6'd16),
      .status_l_ts               (10'd64),
      .status_reject_cause       (5'd0),
      .status_reject_entry       (11'd0),
      .event_missing             (1'b0),
      .event_early               (1'b0),
      .event_late                (1'b0),
      .event_commit_done         (1'b0),
      .event_commit_rejected     (1'b0),
      .event_descriptor          (event_descriptor),
      .event_erasure             (1'b0),
      .cfg_half_window           (cfg_half_window),
      .cfg_llr_scale             (cfg_llr_scale),
      .cfg_esn0_threshold        (cfg_esn0_threshold),
      .cfg_soft_sat_threshold    (cfg_soft_sat_threshold),
      .stat_clear_demod_bursts   (unit_clear[0]),
      .stat_clear_demod_erased   (unit_clear[1]),
      .stat_clear_demod_missed   (unit_clear[2]),
      .stat_clear_soft_records   (unit_clear[3]),
      .stat_clear_soft_overflow  (unit_clear[4]),
      .stat_clear_soft_no_signal (unit_clear[5]),
      .stat_clear_soft_saturation(unit_clear[6]),
      .stat_clear_soft_plan_error(unit_clear[7]),
      .stat_clear_soft_relock    (unit_clear[8]),
      .stat_clear_soft_dropped   (unit_clear[9]),
      .stat_demod_bursts         (unit_stat[0]),
      .stat_demod_erased         (unit_stat[1]),
      .stat_demod_missed         (unit_stat[2]),
      .stat_soft_records         (unit_stat[3]),
      .stat_soft_overflow        (unit_stat[4]),
      .stat_soft_no_signal       (unit_stat[5]),
      .stat_soft_saturation      (unit_stat[6]),
      .stat_soft_plan_error      (unit_stat[7]),
      .stat_soft_relock          (unit_stat[8]),
      .stat_soft_dropped         (unit_stat[9]),
      .stat_soft_drop_event      (soft_drop_event),
      .cfg_signal_level          (cfg_signal_level),
      .cfg_uw_threshold          (cfg_uw_threshold),
      .cfg_period_frames         (cfg_period_frames),
      .stat_clear_tmon_measured  (unit_clear[10]),
      .stat_clear_tmon_no_monitor(unit_clear[11]),
      .stat_clear_tmon_no_signal (unit_clear[12]),
      .stat_clear_tmon_outside   (unit_clear[13]),
      .stat_clear_tmon_lost      (unit_clear[14]),
      .stat_clear_rpt_dropped    (unit_clear[15]),
      .stat_clear_rpt_late       (unit_clear[16]),
      .stat_clear_rpt_lost       (unit_clear[17]),
      .stat_tmon_measured        (unit_stat[10]),
      .stat_tmon_no_monitor      (unit_stat[11]),
      .stat_tmon_no_signal       (unit_stat[12]),
      .stat_tmon_outside         (unit_stat[13]),
      .stat_tmon_lost            (unit_stat[14]),
      .stat_rpt_dropped          (unit_stat[15]),
      .stat_rpt_late             (unit_stat[16]),
      .stat_rpt_lost             (unit_stat[17]),
      .stat_rpt_drop_event       (report_drop_event)
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog");
    $fatal(1, "watchdog");
  end

  // APB master
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error,
                     output int waits);
    @(posedge clk);
    PSEL <= 1'b1;
    PENABLE <= 1'b0;
    PWRITE <= write;
    PADDR <= address;
    PWDATA <= data;
    PSTRB <= write ? strobe : 4'h0;
    @(posedge clk);
    PENABLE <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      if (!PREADY) waits++;
    end while (!PREADY);
    rdata = PRDATA;
    error = PSLVERR;
    PSEL <= 1'b0;
    PENABLE <= 1'b0;
  endtask

  task automatic expect_write(logic [15:0] address, logic [31:0] data, logic error_expected);
    logic [31:0] rdata;
    logic error;
    int waits;
    apb(1, address, data, 4'hF, rdata, error, waits);
    if (error !== error_expected) begin
      errors++;
      $display("ERROR: write %h = %h PSLVERR %b expected %b", address, data, error, error_expected);
    end
  endtask

  task automatic expect_read(logic [15:0] address, logic [31:0] expected,
                             logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] rdata;
    logic error;
    int waits;
    apb(0, address, 0, 0, rdata, error, waits);
    if (error || ((rdata ^ expected) & mask) != 0) begin
      errors++;
      $display("ERROR: read %h = %h PSLVERR %b expected %h", address, rdata, error, expected);
    end
  endtask

  task automatic expect_read_refused(logic [15:0] address);
    logic [31:0] rdata;
    logic error;
    int waits;
    apb(0, address, 0, 0, rdata, error, waits);
    if (!error || rdata !== 32'h0) begin
      errors++;
      $display("ERROR: read %h = %h PSLVERR %b, expected a refusal", address, rdata, error);
    end
  endtask

  // Coefficient model, h[n] for n below 1024 by symmetry
  logic [15:0] h[512];

  function automatic logic [15:0] tap(int n);
    return n < 512 ? h[n] : h[1023-n];
  endfunction

  function automatic int stored_index(int n);
    return n < 512 ? n : 1023 - n;
  endfunction

  task automatic check_row(int branch, logic [3:0] zero_words, logic error_expected);
    coef_req <= 1'b1;
    coef_branch <= 5'(branch);
    @(posedge clk);
    coef_req <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    for (int k = 0; k < 16; k++) begin
      automatic logic [15:0] expected = zero_words[k/4] ? 16'h0 : tap(64 * k + branch);
      if (coef_row[16*k+:16] !== expected) begin
        errors++;
        $display("ERROR: branch %0d tap %0d = %h expected %h", branch, k, coef_row[16*k+:16],
                 expected);
      end
    end
    if (coef_error !== error_expected) begin
      errors++;
      $display("ERROR: branch %0d coef_error %b", branch, coef_error);
    end
  endtask

  // Unit settings as the register description gives them
  localparam logic [15:0] SETTING_ADDRESS[7] = '{
      16'h0300,
      16'h0304,
      16'h0308,
      16'h030C,
      16'h0400,
      16'h0404,
      16'h0408
  };
  localparam logic [31:0] SETTING_RESET[7] = '{16, 1024, 0, 256, 64, 6, 4};
  localparam logic [31:0] SETTING_MASK[7] = '{
      32'h0000_001F,
      32'h0000_0FFF,
      32'h0000_00FF,
      32'h0000_01FF,
      32'h0000_FFFF,
      32'h0000_003F,
      32'h0000_00FF
  };

  function automatic logic [15:0] unit_counter_address(int i);
    return i < 10 ? 16'h0340 + 16'(4 * i) : 16'h0440 + 16'(4 * (i - 10));
  endfunction

  function automatic logic [31:0] setting_port(int i);
    case (i)
      0: return 32'(cfg_half_window);
      1: return 32'(cfg_llr_scale);
      2: return 32'(cfg_esn0_threshold);
      3: return 32'(cfg_soft_sat_threshold);
      4: return 32'(cfg_signal_level);
      5: return 32'(cfg_uw_threshold);
      default: return 32'(cfg_period_frames);
    endcase
  endfunction

  // Clear pulses seen, and the cycle of the last one
  int clear_count[18];
  int clear_cycle[18];
  int done_cycle;

  always @(posedge clk) begin
    if (PSEL && PENABLE && PREADY) done_cycle <= cycle;
    for (int i = 0; i < 18; i++)
    if (unit_clear[i] === 1'b1) begin
      clear_count[i]++;
      clear_cycle[i] = cycle;
    end else if (unit_clear[i] !== 1'b0) begin
      errors++;
      $display("ERROR: clear pulse %0d unknown", i);
    end
  end

  // Register read that must not be refused
  task automatic read_register(input logic [15:0] address, output logic [31:0] value);
    logic error;
    int   waits;
    apb(0, address, 0, 0, value, error, waits);
    if (error) begin
      errors++;
      $display("ERROR: read %h refused", address);
    end
  endtask

  // Unit read ports at their fixed latencies
  task automatic term_read(input int index, output logic [15:0] value, output logic flag);
    @(posedge clk);
    term_req   <= 1'b1;
    term_index <= 12'(index);
    @(posedge clk);
    term_req <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    value = term_freq;
    flag  = term_error;
  endtask

  task automatic issue_read(input bit bank, input int address, output logic [31:0] value,
                            output logic flag);
    @(posedge clk);
    issue_req <= 1'b1;
    issue_bank <= bank;
    issue_address <= 11'(address);
    @(posedge clk);
    issue_req <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    value = issue_data;
    flag  = issue_error;
  endtask

  task automatic load_coefficients();
    for (int n = 0; n < 512; n++) begin
      h[n] = 16'($urandom_range(1, 65535));
      expect_write(16'h2000 + 16'(4 * n), {16'h0, h[n]}, 1'b0);
    end
  endtask

  // Scrubber visits every memory within one pass
  localparam int SCRUB_TEST_PERIOD = 4;
  localparam int SCRUB_PASS_WORDS = 2048 + 2048 + 32 + 4096;
  localparam int SCRUB_MARGIN = 64;

  task automatic run_scrub();
    int plan_address[2];
    logic [31:0] plan_value[2];
    int coefficient;
    logic [15:0] coefficient_value;
    int terminal;
    logic [15:0] terminal_value;
    int planted_cycle;
    int deadline;
    int plan_seen = -1;
    int coef_seen = -1;
    int term_seen = -1;
    logic [31:0] plan_count;
    logic [31:0] coef_count;
    logic [31:0] term_count;
    logic [31:0] value;

    // Let the reset period run out before the short one applies
    expect_write(16'h0080, SCRUB_TEST_PERIOD, 1'b0);
    repeat (4096 + 2 * SCRUB_TEST_PERIOD) @(posedge clk);
    expect_write(16'h005C, 32'h0, 1'b0);
    expect_write(16'h0064, 32'h0, 1'b0);
    expect_write(16'h006C, 32'h0, 1'b0);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);

    // Plant one single-bit error in each memory
    for (int bank = 0; bank < 2; bank++) begin
      plan_address[bank] = $urandom_range(0, 2047);
      plan_value[bank]   = $urandom;
    end
    coefficient = $urandom_range(0, 511);
    coefficient_value = 16'($urandom);
    terminal = $urandom_range(0, 4095);
    terminal_value = 16'($urandom);
    expect_write(16'h0028, 32'h1, 1'b0);
    for (int bank = 0; bank < 2; bank++) begin
      shadow_bank = bank[0];
      expect_write(16'h4000 + 16'(4 * plan_address[bank]), plan_value[bank], 1'b0);
    end
    expect_write(16'h2000 + 16'(4 * coefficient), {16'h0, coefficient_value}, 1'b0);
    expect_write(16'h8000 + 16'(4 * terminal), {16'h0, terminal_value}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    planted_cycle = cycle;
    deadline = planted_cycle + SCRUB_PASS_WORDS * SCRUB_TEST_PERIOD + SCRUB_MARGIN;
    $display("INFO: errors planted in plan words %0d and %0d, coefficient %0d, terminal %0d",
             plan_address[0], plan_address[1], coefficient, terminal);

    // Wait for the scrubber to correct all four
    while ((plan_seen < 0 || coef_seen < 0 || term_seen < 0) && cycle < deadline) begin
      read_register(16'h005C, plan_count);
      read_register(16'h0064, coef_count);
      read_register(16'h006C, term_count);
      if (plan_seen < 0 && plan_count >= 2) plan_seen = cycle - planted_cycle;
      if (coef_seen < 0 && coef_count >= 1) coef_seen = cycle - planted_cycle;
      if (term_seen < 0 && term_count >= 1) term_seen = cycle - planted_cycle;
    end
    $display("MEASURE scrub_bound_cycles %0d", deadline - planted_cycle);
    $display("MEASURE scrub_found_cycles plan %0d coef %0d term %0d", plan_seen, coef_seen,
             term_seen);
    if (plan_seen < 0 || coef_seen < 0 || term_seen < 0) begin
      errors++;
      $display(
          "ERROR: scrubber missed an error within %0d cycles (plan %0d of 2, coef %0d, term %0d)",
          deadline - planted_cycle, plan_count, coef_count, term_count);
    end

    // Check every word reads clean after its write-back
    repeat (32) @(posedge clk);
    read_register(16'h005C, plan_count);
    read_register(16'h0064, coef_count);
    read_register(16'h006C, term_count);
    if (plan_count != 2 || coef_count != 1 || term_count != 1) begin
      errors++;
      $display("ERROR: corrections counted plan %0d coef %0d term %0d, expected 2, 1, 1",
               plan_count, coef_count, term_count);
    end
    for (int bank = 0; bank < 2; bank++) begin
      shadow_bank = bank[0];
      expect_read(16'h4000 + 16'(4 * plan_address[bank]), plan_value[bank]);
    end
    expect_read(16'h2000 + 16'(4 * coefficient), {16'h0, coefficient_value});
    expect_read(16'h8000 + 16'(4 * terminal), {16'h0, terminal_value});
    expect_read(16'h005C, plan_count);
    expect_read(16'h0064, coef_count);
    expect_read(16'h006C, term_count);
    expect_read(16'h0020, 32'h0000_0100, 32'h0000_01E0);
    $display("INFO: scrubber repaired all four memories");
  endtask

  // Uncorrectable words on the unit read ports
  task automatic run_uncorrectable();
    int terminal;
    logic [15:0] terminal_value;
    logic [15:0] neighbour_value;
    int plan_address[2];
    logic [31:0] plan_value[2];
    int branch;
    int codeword;
    logic [15:0] word16;
    logic [31:0] word32;
    logic flag;

    // Stop the scrubber so that only the reads below count
    expect_write(16'h0080, 32'h0, 1'b0);
    repeat (8) @(posedge clk);
    expect_write(16'h0060, 32'h0, 1'b0);
    expect_write(16'h0068, 32'h0, 1'b0);
    expect_write(16'h0070, 32'h0, 1'b0);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);

    // Terminal word with two flipped bits reads as zero with term_error
    terminal = $urandom_range(0, 4094);
    terminal_value = 16'($urandom_range(16'h8004, 16'hFFFF));
    neighbour_value = 16'($urandom_range(1, 65535));
    expect_write(16'h8000 + 16'(4 * (terminal + 1)), {16'h0, neighbour_value}, 1'b0);
    expect_write(16'h0028, 32'h3, 1'b0);
    expect_write(16'h8000 + 16'(4 * terminal), {16'h0, terminal_value}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    for (int pass = 0; pass < 2; pass++) begin
      term_read(terminal, word16, flag);
      if (word16 !== 16'h0 || flag !== 1'b1) begin
        errors++;
        $display("ERROR: uncorrectable terminal %0d read %h term_error %b, expected 0000 and 1",
                 terminal, word16, flag);
      end
      term_read(terminal + 1, word16, flag);
      if (word16 !== neighbour_value || flag !== 1'b0) begin
        errors++;
        $display("ERROR: terminal %0d read %h term_error %b after an uncorrectable word",
                 terminal + 1, word16, flag);
      end
    end
    apb(0, 16'h8000 + 16'(4 * terminal), 0, 0, word32, flag, waits);
    if (flag !== 1'b1 || word32 !== {16'h0, terminal_value ^ 16'h3}) begin
      errors++;
      $display("ERROR: APB read of terminal %0d = %h PSLVERR %b, expected raw %h", terminal,
               word32, flag, terminal_value ^ 16'h3);
    end
    expect_read(16'h0090, 32'(terminal));
    expect_read(16'h0070, 32'd3);
    expect_read(16'h0020, 32'h0000_0080, 32'h0000_0080);
    $display("INFO: uncorrectable terminal word checked");

    // Plan entry with two flipped bits reaches issue as raw bits with issue_error
    for (int bank = 0; bank < 2; bank++) begin
      plan_address[bank] = $urandom_range(0, 2047);
      plan_value[bank] = $urandom;
      shadow_bank = bank[0];
      expect_write(16'h0028, 32'h3, 1'b0);
      expect_write(16'h4000 + 16'(4 * plan_address[bank]), plan_value[bank], 1'b0);
      expect_write(16'h0028, 32'h0, 1'b0);
      issue_read(bank[0], plan_address[bank], word32, flag);
      if (word32 !== (plan_value[bank] ^ 32'h3) || flag !== 1'b1) begin
        errors++;
        $display(
            "ERROR: uncorrectable plan entry %0d of bank %0d issued %h issue_error %b, expected %h and 1",
            plan_address[bank], bank, word32, flag, plan_value[bank] ^ 32'h3);
      end
      repeat (4) @(posedge clk);
      expect_read(16'h008C, {20'h0, bank[0], 11'(plan_address[bank])});
    end
    expect_read(16'h0060, 32'd2);
    expect_read(16'h0020, 32'h0000_0020, 32'h0000_0020);
    $display("INFO: uncorrectable plan entries checked");

    // Coefficient codeword with two flipped bits zeroes its four taps
    load_coefficients();
    branch   = $urandom_range(0, 31);
    codeword = $urandom_range(1, 3);
    expect_write(16'h0028, 32'h3, 1'b0);
    expect_write(16'h2000 + 16'(4 * stored_index(64 * 4 * codeword + branch)), {
                 16'h0, tap(64 * 4 * codeword + branch)}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    check_row(branch, 4'(1 << codeword), 1'b1);
    check_row((branch + 1) % 32, 4'b0000, 1'b0);
    repeat (4) @(posedge clk);
    expect_read(16'h0088, {22'h0, 2'(codeword), 3'h0, 5'(branch)});
    expect_read(16'h0068, 32'd1);
    expect_read(16'h0020, 32'h0000_0040, 32'h0000_0040);
    for (int k = 4 * codeword; k < 4 * codeword + 4; k++)
      expect_write(16'h2000 + 16'(4 * stored_index(64 * k + branch)), {16'h0, tap(64 * k + branch)},
                   1'b0);
    check_row(branch, 4'b0000, 1'b0);
    $display("INFO: uncorrectable coefficient codeword checked");
  endtask

  // Plan upset injection through PLAN_UPSET
  localparam logic [31:0] UPSET_FLIP = 32'h8000_0000;

  task automatic upset(input int entry, input logic [31:0] data_mask, input logic [6:0] check_mask,
                       output logic error, output int waits);
    logic [31:0] ignored;
    expect_write(16'h002C, data_mask, 1'b0);
    expect_write(16'h0030, {25'h0, check_mask}, 1'b0);
    apb(1, 16'h0034, UPSET_FLIP | 32'(entry), 4'hF, ignored, error, waits);
  endtask

  task automatic expect_upset(int entry, logic [31:0] data_mask, logic [6:0] check_mask);
    logic error;
    int   waits;
    upset(entry, data_mask, check_mask, error, waits);
    if (error !== 1'b0 || waits < 5) begin
      errors++;
      $display(
          "ERROR: upset of entry %0d PSLVERR %b after %0d wait states, expected 0 and 5 or more",
          entry, error, waits);
    end
  endtask

  // Issue read that must return this word and flag
  task automatic expect_issue(bit bank, int entry, logic [31:0] expected, logic flag_expected);
    logic [31:0] value;
    logic flag;
    issue_read(bank, entry, value, flag);
    if (value !== expected || flag !== flag_expected) begin
      errors++;
      $display("ERROR: issue read of entry %0d in bank %0d = %h issue_error %b, expected %h and %b",
               entry, bank, value, flag, expected, flag_expected);
    end

    // Let the counters take the read
    repeat (2) @(posedge clk);
  endtask

  // Two different bit positions below a limit
  function automatic logic [31:0] two_bits(int limit);
    int first;
    int second;
    first  = $urandom_range(0, limit - 1);
    second = (first + $urandom_range(1, limit - 1)) % limit;
    return (32'h1 << first) | (32'h1 << second);
  endfunction

  task automatic run_upset();
    localparam int ENTRIES = 7;
    int entry[ENTRIES];
    logic [31:0] value[2][ENTRIES];
    logic [31:0] mask;
    logic [6:0] check_mask;
    logic [31:0] ignored;
    logic error;
    int waits;
    int hammered;
    logic [31:0] corrected_before;

    // Stop the scrubber so that only the reads below count
    expect_write(16'h0080, 32'h0, 1'b0);
    repeat (8) @(posedge clk);
    expect_write(16'h005C, 32'h0, 1'b0);
    expect_write(16'h0060, 32'h0, 1'b0);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);

    // Reset values and writable bits
    expect_read(16'h002C, 32'h0);
    expect_read(16'h0030, 32'h0);
    expect_read(16'h0034, 32'h0);
    expect_write(16'h002C, 32'hFFFF_FFFF, 1'b0);
    expect_read(16'h002C, 32'hFFFF_FFFF);
    expect_write(16'h0030, 32'hFFFF_FFFF, 1'b0);
    expect_read(16'h0030, 32'h0000_007F);
    apb(1, 16'h0034, 32'h7FFF_FFFF, 4'hF, ignored, error, waits);
    if (error !== 1'b0 || waits != 0) begin
      errors++;
      $display("ERROR: PLAN_UPSET without FLIP PSLVERR %b after %0d wait states", error, waits);
    end
    expect_read(16'h0034, 32'h0000_07FF);
    $display("INFO: upset registers checked");

    // Different words at the same entries of the two banks
    for (int i = 0; i < ENTRIES; i++) begin
      do begin
        entry[i] = $urandom_range(0, 2047);
        for (int j = 0; j < i; j++) if (entry[j] == entry[i]) entry[i] = -1;
      end while (entry[i] < 0);
      for (int bank = 0; bank < 2; bank++) begin
        value[bank][i] = $urandom;
        shadow_bank = bank[0];
        expect_write(16'h4000 + 16'(4 * entry[i]), value[bank][i], 1'b0);
      end
    end

    // Bank 0 active from here
    shadow_bank = 1'b1;
    issue_bank = 1'b0;

    // One data bit is corrected and counted on every read
    mask = 32'h1 << $urandom_range(0, 31);
    expect_upset(entry[0], mask, 7'h0);
    expect_issue(0, entry[0], value[0][0], 1'b0);
    expect_issue(0, entry[0], value[0][0], 1'b0);
    expect_read(16'h005C, 32'd2);
    expect_read(16'h0060, 32'd0);
    expect_read(16'h0020, 32'h0000_0100, 32'h0000_0120);
    expect_read(16'h4000 + 16'(4 * entry[0]), value[1][0]);
    expect_read(16'h005C, 32'd2);

    // One check bit
    expect_upset(entry[1], 32'h0, 7'h1 << $urandom_range(0, 6));
    expect_issue(0, entry[1], value[0][1], 1'b0);
    expect_read(16'h005C, 32'd3);

    // The same bit again restores the stored word
    expect_upset(entry[0], mask, 7'h0);
    expect_issue(0, entry[0], value[0][0], 1'b0);
    expect_read(16'h005C, 32'd3);
    $display("INFO: single-bit upsets checked");

    // Two data bits reach issue as raw bits with issue_error
    mask = two_bits(32);
    expect_upset(entry[2], mask, 7'h0);
    expect_issue(0, entry[2], value[0][2] ^ mask, 1'b1);
    repeat (4) @(posedge clk);
    expect_read(16'h008C, {20'h0, 1'b0, 11'(entry[2])});
    expect_read(16'h0060, 32'd1);
    expect_read(16'h0020, 32'h0000_0020, 32'h0000_0020);

    // One data bit and one check bit
    mask = 32'h1 << $urandom_range(0, 31);
    expect_upset(entry[3], mask, 7'h1 << $urandom_range(0, 6));
    expect_issue(0, entry[3], value[0][3] ^ mask, 1'b1);

    // Two check bits
    check_mask = 7'(two_bits(7));
    expect_upset(entry[4], 32'h0, check_mask);
    expect_issue(0, entry[4], value[0][4], 1'b1);
    repeat (4) @(posedge clk);
    expect_read(16'h008C, {20'h0, 1'b0, 11'(entry[4])});
    expect_read(16'h0060, 32'd3);
    expect_read(16'h005C, 32'd3);
    $display("INFO: double-bit upsets checked");

    // Refused while the shadow is locked, and ENTRY keeps its value
    status_locked = 1'b1;
    expect_write(16'h0034, UPSET_FLIP | 32'(entry[5]), 1'b1);
    expect_read(16'h0034, 32'(entry[4]));
    expect_write(16'h0034, 32'(entry[5]), 1'b0);
    expect_read(16'h0034, 32'(entry[5]));
    status_locked = 1'b0;

    // FLIP without the strobe of its byte is a plain register write
    expect_write(16'h002C, two_bits(32), 1'b0);
    apb(1, 16'h0034, UPSET_FLIP | 32'(entry[6]), 4'b0111, ignored, error, waits);
    if (error !== 1'b0 || waits != 0) begin
      errors++;
      $display("ERROR: PLAN_UPSET without byte 3 PSLVERR %b after %0d wait states", error, waits);
    end
    expect_read(16'h0034, 32'(entry[6]));
    expect_issue(0, entry[5], value[0][5], 1'b0);
    expect_issue(0, entry[6], value[0][6], 1'b0);
    expect_read(16'h005C, 32'd3);
    expect_read(16'h0060, 32'd3);
    $display("INFO: refused and partial upset writes checked");

    // Bank 1 active, bank 0 is the shadow and keeps its word
    shadow_bank = 1'b0;
    issue_bank = 1'b1;
    mask = two_bits(32);
    expect_upset(entry[5], mask, 7'h0);
    expect_issue(1, entry[5], value[1][5] ^ mask, 1'b1);
    repeat (4) @(posedge clk);
    expect_read(16'h008C, {20'h0, 1'b1, 11'(entry[5])});
    expect_read(16'h4000 + 16'(4 * entry[5]), value[0][5]);
    expect_read(16'h0060, 32'd4);

    // Issue reads in every cycle hold the injection back
    mask = 32'h1 << $urandom_range(0, 31);
    expect_write(16'h002C, mask, 1'b0);
    expect_write(16'h0030, 32'h0, 1'b0);
    hammered = 0;
    fork
      begin
        @(posedge clk);
        issue_req <= 1'b1;
        issue_bank <= 1'b1;
        issue_address <= 11'(entry[0]);
        repeat (60) begin
          @(posedge clk);
          hammered++;
        end
        issue_req <= 1'b0;
      end
      begin
        repeat (2) @(posedge clk);
        apb(1, 16'h0034, UPSET_FLIP | 32'(entry[6]), 4'hF, ignored, error, waits);
      end
    join
    $display("MEASURE upset_wait_states %0d behind %0d issue reads", waits, hammered);
    if (error !== 1'b0 || waits < 55) begin
      errors++;
      $display("ERROR: upset behind issue reads PSLVERR %b after %0d wait states", error, waits);
    end
    expect_issue(1, entry[6], value[1][6], 1'b0);
    expect_read(16'h005C, 32'd4);
    $display("INFO: upsets of bank 1 checked");

    // One scrubber pass repairs each single-bit error once, here entry 1 of both banks and
    // entry 6 of bank 1
    expect_upset(entry[1], 32'h1 << $urandom_range(0, 31), 7'h0);
    read_register(16'h005C, corrected_before);
    expect_write(16'h0080, 32'd1, 1'b0);
    repeat (SCRUB_PASS_WORDS + SCRUB_MARGIN) @(posedge clk);
    expect_write(16'h0080, 32'd0, 1'b0);
    repeat (8) @(posedge clk);
    expect_read(16'h005C, corrected_before + 32'd3);
    expect_issue(1, entry[1], value[1][1], 1'b0);
    expect_issue(1, entry[6], value[1][6], 1'b0);
    expect_issue(0, entry[1], value[0][1], 1'b0);
    expect_read(16'h005C, corrected_before + 32'd3);
    $display("INFO: scrubber repair of an upset checked");

    // After reset the injection waits for the sweep of the active bank
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    shadow_bank = 1'b1;
    issue_bank = 1'b0;
    mask = two_bits(32);
    apb(1, 16'h002C, mask, 4'hF, ignored, error, waits);
    if (error !== 1'b0 || waits != 0) begin
      errors++;
      $display("ERROR: mask write during the sweep PSLVERR %b after %0d wait states", error, waits);
    end
    apb(1, 16'h0034, UPSET_FLIP | 32'(entry[0]), 4'hF, ignored, error, waits);
    $display("MEASURE upset_sweep_wait_states %0d", waits);
    if (error !== 1'b0 || waits < 2000) begin
      errors++;
      $display("ERROR: upset after reset PSLVERR %b after %0d wait states", error, waits);
    end
    expect_issue(0, entry[0], mask, 1'b1);
    $display("INFO: upset during the reset sweep checked");
  endtask

  // Cycles in which issue_error is asserted
  int issue_error_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && issue_error === 1'b1) issue_error_cycles++;
  end

  // issue_error follows issue reads only, never a scrubber read of the issued bank
  task automatic run_issue_error_scrub();
    int entry;
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] count;
    int earlier;

    // Stop the scrubber and write the entry into bank 0 while it is the shadow
    expect_write(16'h0080, 32'h0, 1'b0);
    repeat (8) @(posedge clk);
    entry = $urandom_range(0, 2047);
    value = $urandom;
    shadow_bank = 1'b0;
    expect_write(16'h4000 + 16'(4 * entry), value, 1'b0);

    // Bank 0 active and issued, two data bits inverted
    shadow_bank = 1'b1;
    issue_bank = 1'b0;
    mask = two_bits(32);
    expect_upset(entry, mask, 7'h0);
    expect_write(16'h0060, 32'h0, 1'b0);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);

    // One scrubber pass with no issue read
    earlier = issue_error_cycles;
    expect_write(16'h0080, 32'd1, 1'b0);
    repeat (SCRUB_PASS_WORDS + SCRUB_MARGIN) @(posedge clk);
    expect_write(16'h0080, 32'd0, 1'b0);
    repeat (8) @(posedge clk);
    read_register(16'h0060, count);
    $display("MEASURE scrub_uncorrectable_reads %0d, issue_error cycles %0d", count,
             issue_error_cycles - earlier);
    if (count < 1) begin
      errors++;
      $display("ERROR: the scrubber pass found no uncorrectable plan entry");
    end
    expect_read(16'h008C, {20'h0, 1'b0, 11'(entry)});
    expect_read(16'h0020, 32'h0000_0020, 32'h0000_0020);
    if (issue_error_cycles != earlier) begin
      errors++;
      $display("ERROR: issue_error asserted in %0d cycles of a scrubber pass without issue reads",
               issue_error_cycles - earlier);
    end
    $display("INFO: scrubber read of the issued bank left issue_error low");

    // Clear the count, then an issue read of the entry asserts issue_error for one cycle
    expect_write(16'h0060, 32'h0, 1'b0);
    expect_read(16'h0060, 32'h0);
    earlier = issue_error_cycles;
    expect_issue(0, entry, value ^ mask, 1'b1);
    repeat (4) @(posedge clk);
    if (issue_error_cycles != earlier + 1) begin
      errors++;
      $display("ERROR: issue_error asserted in %0d cycles for one issue read",
               issue_error_cycles - earlier);
    end
    expect_read(16'h0060, 32'd1);
    $display("INFO: issue read of the entry asserted issue_error");
  endtask

  // Checker read of the shadow bank, held until granted and answered three cycles later
  task automatic checker_read(input int address, output logic [31:0] value, output logic flag);
    @(posedge clk);
    check_req <= 1'b1;
    check_address <= 11'(address);
    @(negedge clk);
    while (!check_grant) @(negedge clk);
    @(posedge clk);
    check_req <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    value = check_data;
    flag  = check_error;
  endtask

  task automatic expect_checker_read(int entry, logic [31:0] expected, logic flag_expected);
    logic [31:0] value;
    logic flag;
    checker_read(entry, value, flag);
    if (value !== expected || flag !== flag_expected) begin
      errors++;
      $display("ERROR: checker read of entry %0d = %h check_error %b, expected %h and %b", entry,
               value, flag, expected, flag_expected);
    end

    // Let the counters take the read
    repeat (2) @(posedge clk);
  endtask

  // Cycles in which check_error is asserted
  int check_error_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && check_error === 1'b1) check_error_cycles++;
  end

  // check_error follows checker reads only, never a scrubber or APB read of the shadow bank
  task automatic run_check_error_scrub();
    int entry;
    int clean_entry;
    logic [31:0] value;
    logic [31:0] clean_value;
    logic [31:0] rdata;
    logic [31:0] count;
    logic error;
    int waits;
    int earlier;

    // Stop the scrubber, then write one entry with both data bits of ECC_INJECT and one clean
    expect_write(16'h0080, 32'h0, 1'b0);
    repeat (8) @(posedge clk);
    shadow_bank = 1'b1;
    issue_bank = 1'b0;
    entry = $urandom_range(0, 2047);
    clean_entry = (entry + $urandom_range(1, 2047)) % 2048;
    value = $urandom;
    clean_value = $urandom;
    expect_write(16'h0028, 32'h3, 1'b0);
    expect_write(16'h4000 + 16'(4 * entry), value, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    expect_write(16'h4000 + 16'(4 * clean_entry), clean_value, 1'b0);
    expect_write(16'h0060, 32'h0, 1'b0);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);

    // One scrubber pass with no checker read
    earlier = check_error_cycles;
    expect_write(16'h0080, 32'd1, 1'b0);
    repeat (SCRUB_PASS_WORDS + SCRUB_MARGIN) @(posedge clk);
    expect_write(16'h0080, 32'd0, 1'b0);
    repeat (8) @(posedge clk);
    read_register(16'h0060, count);
    $display("MEASURE scrub_uncorrectable_reads %0d, check_error cycles %0d", count,
             check_error_cycles - earlier);
    if (count < 1) begin
      errors++;
      $display("ERROR: the scrubber pass found no uncorrectable plan entry");
    end
    expect_read(16'h008C, {20'h0, 1'b1, 11'(entry)});
    expect_read(16'h0020, 32'h0000_0020, 32'h0000_0020);
    if (check_error_cycles != earlier) begin
      errors++;
      $display("ERROR: check_error asserted in %0d cycles of a scrubber pass without checker reads",
               check_error_cycles - earlier);
    end
    $display("INFO: scrubber pass of the shadow bank checked");

    // An APB read of the entry is refused with the raw data bits and leaves check_error low
    expect_write(16'h0060, 32'h0, 1'b0);
    earlier = check_error_cycles;
    apb(0, 16'h4000 + 16'(4 * entry), 0, 0, rdata, error, waits);
    repeat (4) @(posedge clk);
    if (error !== 1'b1 || rdata !== (value ^ 32'h3)) begin
      errors++;
      $display("ERROR: APB read of the entry = %h PSLVERR %b, expected %h and 1", rdata, error,
               value ^ 32'h3);
    end
    if (check_error_cycles != earlier) begin
      errors++;
      $display("ERROR: check_error asserted in %0d cycles for an APB read",
               check_error_cycles - earlier);
    end
    expect_read(16'h0060, 32'd1);
    $display("INFO: APB read of the uncorrectable entry checked");

    // A checker read of the entry asserts check_error for one cycle, a clean entry after it none
    expect_write(16'h0060, 32'h0, 1'b0);
    earlier = check_error_cycles;
    expect_checker_read(entry, value ^ 32'h3, 1'b1);
    expect_checker_read(clean_entry, clean_value, 1'b0);
    repeat (4) @(posedge clk);
    if (check_error_cycles != earlier + 1) begin
      errors++;
      $display("ERROR: check_error asserted in %0d cycles for one uncorrectable checker read",
               check_error_cycles - earlier);
    end
    expect_read(16'h0060, 32'd1);
    $display("INFO: checker reads of the shadow bank checked");
  endtask

  // Scrubber reads that a write overtakes, found through the memories' own ports
  `define BANK0 dut.plan_banks.g_bank[0].bank
  `define COEF dut.coef

  int race_entry = -1;
  int race_row = -1;
  longint plan_scrub_cycle = -100;
  longint coef_scrub_cycle = -100;
  int plan_races = 0;
  int coef_races = 0;

  always @(posedge clk) begin
    if (`BANK0.grant_scrub && int'(`BANK0.ram_address) == race_entry) plan_scrub_cycle <= cycle;
    if (`BANK0.ram_write && int'(`BANK0.ram_address) == race_entry && cycle - plan_scrub_cycle <= 3)
      plan_races++;
    if (`COEF.grant_scrub && int'(`COEF.ram_address) == race_row) coef_scrub_cycle <= cycle;
    if (`COEF.ram_write && int'(`COEF.ram_address) == race_row && cycle - coef_scrub_cycle <= 3)
      coef_races++;
  end

  task automatic run_scrub_race();
    localparam int OFFSETS = 4;
    logic [31:0] plan_value;
    logic [15:0] coef_value;
    int coefficient;
    int trigger;

    // Every write leaves a single-bit error, so every scrubber read asks for a repair
    expect_write(16'h0080, 32'h0, 1'b0);
    shadow_bank = 1'b0;
    race_entry  = $urandom_range(0, 2047);
    coefficient = $urandom_range(0, 511);
    race_row    = coefficient[5] ? 31 - coefficient[4:0] : coefficient[4:0];
    expect_write(16'h0028, 32'h1, 1'b0);
    expect_write(16'h4000 + 16'(4 * race_entry), $urandom, 1'b0);
    expect_write(16'h2000 + 16'(4 * coefficient), {16'h0, 16'($urandom)}, 1'b0);
    expect_write(16'h0080, 32'h1, 1'b0);

    // Start a plan write as the scrubber reaches the entry, at four offsets
    for (int offset = 0; offset < OFFSETS; offset++) begin
      trigger = (race_entry + 2047 + offset / 2) % 2048;
      do
      @(negedge clk);
      while (!(dut.scrub_target_reg == 2'd0 && int'(`BANK0.scrub_address_reg) == trigger));
      if (offset % 2 == 1) @(posedge clk);
      plan_value = $urandom;
      expect_write(16'h4000 + 16'(4 * race_entry), plan_value, 1'b0);
      repeat (16) @(posedge clk);
      expect_read(16'h4000 + 16'(4 * race_entry), plan_value);
    end

    // Start a coefficient write as the scrubber nears its row, at four offsets
    for (int offset = 0; offset < OFFSETS; offset++) begin
      trigger = (race_row + 31 - offset) % 32;
      do
      @(negedge clk);
      while (!(dut.scrub_target_reg == 2'd2 && int'(`COEF.scrub_row_reg) == trigger));
      coef_value = 16'($urandom);
      expect_write(16'h2000 + 16'(4 * coefficient), {16'h0, coef_value}, 1'b0);
      repeat (16) @(posedge clk);
      expect_read(16'h2000 + 16'(4 * coefficient), {16'h0, coef_value});
    end
    expect_write(16'h0080, 32'h0, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    $display("MEASURE scrub_races plan %0d coefficient %0d", plan_races, coef_races);
    if (plan_races < 2 || coef_races < 2) begin
      errors++;
      $display("ERROR: too few scrubber reads overtaken by a write to test the repair rule");
    end
  endtask

  // Coefficient-error flag of a codeword under repair
  task automatic break_codeword(int branch, int codeword);
    expect_write(16'h0028, 32'h3, 1'b0);
    expect_write(16'h2000 + 16'(4 * stored_index(64 * 4 * codeword + branch)), {
                 16'h0, tap(64 * 4 * codeword + branch)}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
  endtask

  task automatic write_tap(int branch, int k, logic [15:0] value);
    h[stored_index(64*k+branch)] = value;
    expect_write(16'h2000 + 16'(4 * stored_index(64 * k + branch)), {16'h0, value}, 1'b0);
  endtask

  task automatic run_coef_repair();
    int branch;
    int other;
    int codeword;
    int order[4];
    logic [31:0] rdata;
    logic error;
    int waits;

    expect_write(16'h0080, 32'h0, 1'b0);
    load_coefficients();
    branch   = $urandom_range(0, 31);
    other    = (branch + 1 + $urandom_range(0, 30)) % 32;
    codeword = $urandom_range(0, 3);

    // Taps in random order, one written twice, and a refused write that counts for nothing
    break_codeword(branch, codeword);
    check_row(branch, 4'(1 << codeword), 1'b1);
    order = '{0, 1, 2, 3};
    order.shuffle();
    for (int i = 0; i < 4; i++) order[i] += 4 * codeword;
    write_tap(branch, order[0], 16'($urandom));
    for (int i = 0; i < 4; i++) if (i != 0) h[stored_index(64*order[i]+branch)] = 16'h0;
    check_row(branch, 4'b0000, 1'b1);
    write_tap(branch, order[0], 16'($urandom));
    write_tap(branch, order[1], 16'($urandom));
    apb(1, 16'h2000 + 16'(4 * stored_index(64 * order[2] + branch)), 32'h1234, 4'h3, rdata, error,
        waits);
    if (!error) begin
      errors++;
      $display("ERROR: partial coefficient write accepted");
    end
    write_tap(branch, order[3], 16'($urandom));
    check_row(branch, 4'b0000, 1'b1);
    check_row(other, 4'b0000, 1'b0);
    write_tap(branch, order[2], 16'($urandom));
    check_row(branch, 4'b0000, 1'b0);
    $display("INFO: flag held until all four taps are written");

    // A new double-bit error during a repair starts the count again
    break_codeword(branch, codeword);
    write_tap(branch, 4 * codeword, 16'($urandom));
    write_tap(branch, 4 * codeword + 1, 16'($urandom));
    break_codeword(branch, codeword);
    check_row(branch, 4'(1 << codeword), 1'b1);
    write_tap(branch, 4 * codeword + 2, 16'($urandom));
    for (int k = 4 * codeword; k < 4 * codeword + 4; k++)
      if (k != 4 * codeword + 2) h[stored_index(64*k+branch)] = 16'h0;
    write_tap(branch, 4 * codeword + 3, 16'($urandom));
    check_row(branch, 4'b0000, 1'b1);
    write_tap(branch, 4 * codeword, 16'($urandom));
    check_row(branch, 4'b0000, 1'b1);
    write_tap(branch, 4 * codeword + 1, 16'($urandom));
    check_row(branch, 4'b0000, 1'b0);
    $display("INFO: new double-bit error during a repair checked");

    // A whole-row write ends the flags of two broken codewords
    break_codeword(branch, 0);
    break_codeword(branch, 3);
    write_tap(branch, 0, 16'($urandom));
    write_tap(branch, 12, 16'($urandom));
    for (int k = 1; k < 16; k++)
      if (k != 12 && (k < 4 || k > 11)) h[stored_index(64*k+branch)] = 16'h0;
    check_row(branch, 4'b0000, 1'b1);
    for (int k = 0; k < 16; k++) begin
      write_tap(branch, k, 16'($urandom));
      check_row(branch, 4'b0000, k < 15);
    end
    $display("INFO: whole-row write checked");

    // The flag ends with the first row read served after the last write
    break_codeword(other, codeword);
    for (int k = 4 * codeword; k < 4 * codeword + 3; k++) write_tap(other, k, 16'($urandom));
    h[stored_index(64*(4*codeword+3)+other)] = 16'h0;
    check_row(other, 4'b0000, 1'b1);
    h[stored_index(64*(4*codeword+3)+other)] = 16'($urandom);
    fork
      expect_write(16'h2000 + 16'(4 * stored_index(64 * (4 * codeword + 3) + other)), {
                   16'h0, h[stored_index(64*(4*codeword+3)+other)]}, 1'b0);
      begin
        logic write_seen;
        write_seen = 1'b0;
        while (!write_seen) begin
          @(negedge clk);
          write_seen = `COEF.ram_write;
        end
        @(posedge clk);
        check_row(other, 4'b0000, 1'b0);
      end
    join

    // Reset forgets a codeword under repair
    break_codeword(branch, codeword);
    write_tap(branch, 4 * codeword, 16'($urandom));
    for (int k = 4 * codeword + 1; k < 4 * codeword + 4; k++) h[stored_index(64*k+branch)] = 16'h0;
    check_row(branch, 4'b0000, 1'b1);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    do read_register(16'h0084, rdata); while (rdata[0]);
    foreach (h[n]) h[n] = 16'h0;
    for (int p = 0; p < 32; p++) check_row(p, 4'b0000, 1'b0);
    $display("INFO: reset of a codeword under repair checked");
  endtask

  // Unit reads in the first cycles after a reset that follows writes
  localparam int SWEEP_BURST = 64;
  localparam int SWEEP_WATCH = 4200;

  int sweep_watch_cycles = 0;
  int sweep_bad_cycles = 0;

  task automatic run_sweep_reads();
    int plan_address[16];
    logic [31:0] plan_value[2][16];
    int terminal[16];
    logic [15:0] terminal_value[16];
    logic [31:0] word32;
    logic [15:0] word16;
    logic flag;
    int sweep_cycles;

    // Fill every memory with non-zero words and read them back once
    load_coefficients();
    for (int i = 0; i < 16; i++) begin
      plan_address[i] = 128 * i + $urandom_range(0, 127);
      terminal[i] = 256 * i + $urandom_range(0, 255);
      terminal_value[i] = 16'($urandom_range(1, 65535));
      expect_write(16'h8000 + 16'(4 * terminal[i]), {16'h0, terminal_value[i]}, 1'b0);
      for (int bank = 0; bank < 2; bank++) begin
        plan_value[bank][i] = $urandom | 32'h1000_0000;
        shadow_bank = bank[0];
        expect_write(16'h4000 + 16'(4 * plan_address[i]), plan_value[bank][i], 1'b0);
      end
    end
    for (int i = 0; i < 16; i++) begin
      term_read(terminal[i], word16, flag);
      if (word16 !== terminal_value[i] || flag !== 1'b0) begin
        errors++;
        $display("ERROR: terminal %0d = %h before reset", terminal[i], word16);
      end
      for (int bank = 0; bank < 2; bank++) begin
        issue_read(bank[0], plan_address[i], word32, flag);
        if (word32 !== plan_value[bank][i] || flag !== 1'b0) begin
          errors++;
          $display("ERROR: plan entry %0d of bank %0d = %h before reset", plan_address[i], bank,
                   word32);
        end
      end
    end
    for (int p = 0; p < 32; p++) check_row(p, 4'b0000, 1'b0);
    $display("INFO: memories loaded, resetting");

    // Reset with the last unit reads still in the output registers
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);

    // Read every port in every cycle from the first cycle after reset
    fork
      begin
        rst_n <= 1'b1;
        for (int i = 0; i < SWEEP_BURST; i++) begin
          coef_req <= 1'b1;
          coef_branch <= 5'(i);
          term_req <= 1'b1;
          term_index <= 12'(terminal[i%16]);
          issue_req <= 1'b1;
          issue_bank <= i[0];
          issue_address <= 11'(plan_address[(i/2)%16]);
          @(posedge clk);
        end
        coef_req  <= 1'b0;
        term_req  <= 1'b0;
        issue_req <= 1'b0;

        // Sparse reads through the rest of the sweep
        for (int i = 0; i < 40; i++) begin
          repeat ($urandom_range(20, 180)) @(posedge clk);
          coef_req <= 1'b1;
          coef_branch <= 5'($urandom);
          term_req <= 1'b1;
          term_index <= 12'(terminal[i%16]);
          issue_req <= 1'b1;
          issue_bank <= i[0];
          issue_address <= 11'(plan_address[i%16]);
          @(posedge clk);
          coef_req  <= 1'b0;
          term_req  <= 1'b0;
          issue_req <= 1'b0;
        end
      end
      for (int i = 0; i < SWEEP_WATCH; i++) begin
        @(negedge clk);
        sweep_watch_cycles++;
        if (coef_row !== 256'h0 || coef_error !== 1'b0 || term_freq !== 16'h0 ||
            term_error !== 1'b0 || issue_data !== 32'h0 || issue_error !== 1'b0) begin
          sweep_bad_cycles++;
          if (sweep_bad_cycles <= 8)
            $display(
                "ERROR: cycle %0d after reset: coef_row %h coef_error %b term_freq %h term_error %b issue_data %h issue_error %b",
                i,
                coef_row,
                coef_error,
                term_freq,
                term_error,
                issue_data,
                issue_error
            );
        end
      end
    join
    errors += sweep_bad_cycles;
    $display("MEASURE sweep_read_cycles %0d, non-zero %0d", sweep_watch_cycles, sweep_bad_cycles);

    // The sweep cleared what was there
    sweep_cycles = SWEEP_WATCH;
    do begin
      read_register(16'h0084, word32);
      sweep_cycles += 3;
    end while (word32[0]);
    expect_read(16'h0020, 32'h0000_0200, 32'h0000_03E0);
    for (int i = 0; i < 16; i += 5) begin
      expect_read(16'h8000 + 16'(4 * terminal[i]), 32'h0);
      for (int bank = 0; bank < 2; bank++) begin
        shadow_bank = bank[0];
        expect_read(16'h4000 + 16'(4 * plan_address[i]), 32'h0);
      end
    end
    expect_read(16'h2000 + 16'(4 * $urandom_range(0, 511)), 32'h0);
    $display("INFO: unit reads during the sweep checked");
  endtask

  int           clear_earlier        [  18];

  logic  [31:0] rdata;
  logic         error;
  int           waits;
  logic  [15:0] term_model           [4096];
  logic  [15:0] saved                [   4];
  logic  [31:0] plan_model           [2048];
  logic  [31:0] uncorrectable_before;

  string        test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    $display("INFO: csr smoke bench starting");
    for (int i = 0; i < 18; i++) unit_stat[i] = $urandom;
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (PREADY !== 1'b0 || irq !== 1'b0 || slot_enable !== 64'h0 || unit_clear !== 18'd0) begin
      errors++;
      $display("ERROR: outputs during reset");
    end
    for (int i = 0; i < 7; i++)
    if (setting_port(i) !== SETTING_RESET[i]) begin
      errors++;
      $display("ERROR: setting %h drives %h during reset", SETTING_ADDRESS[i], setting_port(i));
    end
    rst_n <= 1'b1;

    // Memory access in the first cycle after reset waits for the sweep
    apb(0, 16'h4000, 0, 0, rdata, error, waits);
    $display("MEASURE sweep_wait_cycles %0d", waits);
    if (error || rdata != 0 || waits < 2000) begin
      errors++;
      $display("ERROR: first plan read %h error %b waits %0d", rdata, error, waits);
    end
    do apb(0, 16'h0084, 0, 0, rdata, error, waits); while (rdata[0]);

    // Run one of the memory tests instead of the smoke sequence
    if (test != "smoke") begin
      $display("INFO: test %s", test);
      case (test)
        "scrub": run_scrub();
        "uncorrectable": run_uncorrectable();
        "sweep_reads": run_sweep_reads();
        "upset": run_upset();
        "scrub_race": run_scrub_race();
        "coef_repair": run_coef_repair();
        "issue_error_scrub": run_issue_error_scrub();
        "check_error_scrub": run_check_error_scrub();
        default: begin
          errors++;
          $display("ERROR: unknown test %s", test);
        end
      endcase
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Reset values
    expect_read(16'h0000, 32'h424D_4344);
    expect_read(16'h0004, 32'h0000_0100);
    expect_read(16'h0008, 32'h0040_0010);
    expect_read(16'h0080, 32'h0000_1000);
    expect_read(16'h0100, 32'h0000_1201);
    expect_read(16'h0104, 32'h0000_1000);
    expect_read(16'h0020, 32'h0000_0200);
    $display("INFO: reset values checked");

    // Refused transfers
    expect_write(16'h0008, 32'h0013_0000, 1'b1);
    expect_write(16'h0008, 32'h0012_0003, 1'b1);
    expect_write(16'h0008, 32'h0013_0021, 1'b1);
    expect_write(16'h0008, 32'h0013_0003, 1'b0);
    expect_read(16'h0008, 32'h0013_0003);
    expect_write(16'h0000, 32'h1, 1'b1);
    expect_write(16'h0500, 32'h1, 1'b1);
    expect_write(16'hC000, 32'h1, 1'b1);
    expect_write(16'h0100, 32'h0000_1501, 1'b1);
    expect_write(16'h0100, 32'h0000_1101, 1'b1);
    expect_write(16'h0100, 32'h0000_1401, 1'b0);
    expect_read(16'h0100, 32'h0000_1401);
    if (cfg_dc_shift !== 5'd20) begin
      errors++;
      $display("ERROR: cfg_dc_shift %0d after a write of 20", cfg_dc_shift);
    end
    expect_write(16'h0100, 32'h0000_1201, 1'b0);
    apb(1, 16'h4004, 32'h5, 4'h3, rdata, error, waits);
    if (!error) begin
      errors++;
      $display("ERROR: partial table write accepted");
    end
    status_locked = 1'b1;
    expect_write(16'h4008, 32'h5, 1'b1);
    expect_write(16'h0008, 32'h0013_0003, 1'b1);
    expect_write(16'h0010, 32'h1, 1'b1);
    status_locked = 1'b0;
    $display("INFO: refusals checked");

    // Plan shadow bank and issue port
    for (int i = 0; i < 2048; i += 37) begin
      plan_model[i] = $urandom;
      expect_write(16'h4000 + 16'(4 * i), plan_model[i], 1'b0);
    end
    for (int i = 0; i < 2048; i += 37) expect_read(16'h4000 + 16'(4 * i), plan_model[i]);
    issue_bank  = 1'b1;
    shadow_bank = 1'b0;
    for (int i = 0; i < 2048; i += 37) begin
      @(posedge clk);
      issue_req <= 1'b1;
      issue_address <= 11'(i);
      @(posedge clk);
      issue_req <= 1'b0;
      repeat (2) @(posedge clk);
      @(negedge clk);
      if (issue_data !== plan_model[i] || issue_error !== 1'b0) begin
        errors++;
        $display("ERROR: issue read %0d = %h expected %h", i, issue_data, plan_model[i]);
      end
    end
    $display("INFO: plan bank checked");

    // Coefficients through APB and the row port
    for (int n = 0; n < 512; n++) begin
      h[n] = 16'($urandom);
      expect_write(16'h2000 + 16'(4 * n), {16'h0, h[n]}, 1'b0);
    end
    for (int n = 0; n < 512; n += 7) expect_read(16'h2000 + 16'(4 * n), {16'h0, h[n]});
    for (int p = 0; p < 32; p++) check_row(p, 4'b0000, 1'b0);
    $display("INFO: coefficient rows checked");

    // Single error is corrected and counted
    expect_write(16'h0028, 32'h1, 1'b0);
    expect_write(16'h2000 + 16'(4 * 70), {16'h0, h[70]}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    check_row(6, 4'b0000, 1'b0);
    expect_read(16'h0064, 32'd1);
    expect_read(16'h0020, 32'h0000_0100, 32'h0000_0100);

    // Double error zeroes one codeword of the row
    expect_write(16'h0028, 32'h3, 1'b0);
    expect_write(16'h2000 + 16'(4 * 70), {16'h0, h[70]}, 1'b0);
    expect_write(16'h0028, 32'h0, 1'b0);
    check_row(6, 4'b0001, 1'b1);
    expect_read(16'h0088, 32'h0000_0006);
    expect_read(16'h0020, 32'h0000_0040, 32'h0000_0040);

    // Write one tap of the zeroed codeword, the other three stay zero and the flag stays
    for (int k = 0; k < 4; k++) saved[k] = h[64*k+6];
    read_register(16'h0068, uncorrectable_before);
    h[134] = 16'($urandom_range(1, 65535));
    expect_write(16'h2000 + 16'(4 * 134), {16'h0, h[134]}, 1'b0);
    h[6]   = 16'h0;
    h[70]  = 16'h0;
    h[198] = 16'h0;
    check_row(6, 4'b0000, 1'b1);
    expect_read(16'h2000 + 16'(4 * 6), 32'h0);
    expect_read(16'h2000 + 16'(4 * 134), {16'h0, h[134]});

    // Only the read of the merging write counts, later reads decode clean
    expect_read(16'h0068, uncorrectable_before + 32'd1);
    $display("INFO: partial write over an uncorrectable codeword checked");

    // Rewrite all four taps, the flag ends with the last one not yet written
    for (int k = 0; k < 4; k++) begin
      h[64*k+6] = saved[k];
      expect_write(16'h2000 + 16'(4 * (64 * k + 6)), {16'h0, h[64*k+6]}, 1'b0);
      check_row(6, 4'b0000, k != 3);
    end
    expect_read(16'h0068, uncorrectable_before + 32'd1);
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);
    expect_read(16'h0020, 32'h0);
    $display("INFO: coefficient errors checked");

    // Terminal table
    for (int i = 0; i < 4096; i += 61) begin
      term_model[i] = 16'($urandom);
      expect_write(16'h8000 + 16'(4 * i), {16'h0, term_model[i]}, 1'b0);
    end
    for (int i = 0; i < 4096; i += 61) begin
      @(posedge clk);
      term_req   <= 1'b1;
      term_index <= 12'(i);
      @(posedge clk);
      term_req <= 1'b0;
      repeat (3) @(posedge clk);
      @(negedge clk);
      if (term_freq !== term_model[i] || term_error !== 1'b0) begin
        errors++;
        $display("ERROR: terminal %0d = %h expected %h", i, term_freq, term_model[i]);
      end
    end
    $display("INFO: terminal table checked");

    // Slot phase table
    for (int s = 0; s < 64; s++) expect_write(16'h1000 + 16'(4 * s), 32'(s * 1000), 1'b0);
    for (int s = 0; s < 64; s++) begin
      @(posedge clk);
      phase_req  <= 1'b1;
      phase_slot <= 6'(s);
      @(posedge clk);
      phase_req <= 1'b0;
      @(negedge clk);
      if (phase_word !== 16'(s * 1000)) begin
        errors++;
        $display("ERROR: phase %0d = %h", s, phase_word);
      end
    end
    $display("INFO: phase table checked");

    // Counter cleared in the cycle of an event keeps the event
    fork
      expect_write(16'h0054, 32'h0, 1'b0);
      begin
        do @(negedge clk); while (!(PSEL && PENABLE && PREADY));
        event_descriptor = 1'b1;
        @(negedge clk);
        event_descriptor = 1'b0;
      end
    join
    expect_read(16'h0054, 32'd1);

    // Slot enables
    plan_slot_enable = 64'h0000_00FF_0000_000F;
    expect_write(16'h0200, 32'h0000_0100, 1'b0);
    expect_write(16'h020C, 32'h0000_0080, 1'b0);
    expect_read(16'h0210, 32'h0000_010F);
    expect_read(16'h0214, 32'h0000_007F);
    $display("INFO: slot enables checked");

    // Unit settings: reset values, writable bits and the ports they drive
    for (int i = 0; i < 7; i++) expect_read(SETTING_ADDRESS[i], SETTING_RESET[i]);
    for (int i = 0; i < 7; i++) begin
      automatic logic [31:0] value = $urandom;
      expect_write(SETTING_ADDRESS[i], 32'hFFFF_FFFF, 1'b0);
      expect_read(SETTING_ADDRESS[i], SETTING_MASK[i]);
      expect_write(SETTING_ADDRESS[i], value, 1'b0);
      expect_read(SETTING_ADDRESS[i], value & SETTING_MASK[i]);
      @(negedge clk);
      if (setting_port(i) !== (value & SETTING_MASK[i])) begin
        errors++;
        $display("ERROR: setting %h drives %h", SETTING_ADDRESS[i], setting_port(i));
      end
    end
    for (int i = 0; i < 7; i++) expect_write(SETTING_ADDRESS[i], SETTING_RESET[i], 1'b0);
    for (int i = 0; i < 7; i++) expect_read(SETTING_ADDRESS[i], SETTING_RESET[i]);
    $display("INFO: unit settings checked");

    // Holes around the unit registers are refused
    expect_read_refused(16'h0310);
    expect_read_refused(16'h033C);
    expect_read_refused(16'h0368);
    expect_read_refused(16'h040C);
    expect_read_refused(16'h0460);
    expect_read_refused(16'h0500);
    expect_write(16'h0368, 32'h1, 1'b1);
    expect_write(16'h040C, 32'h1, 1'b1);

    // Unit counters read through and a write sends one clear pulse a cycle later
    for (int i = 0; i < 18; i++) expect_read(unit_counter_address(i), unit_stat[i]);
    for (int i = 0; i < 18; i++) begin
      clear_earlier = clear_count;
      expect_write(unit_counter_address(i), $urandom, 1'b0);
      repeat (3) @(posedge clk);
      for (int j = 0; j < 18; j++) begin
        automatic int expected = clear_earlier[j] + (i == j);
        if (clear_count[j] != expected) begin
          errors++;
          $display("ERROR: write to %h gave %0d clear pulses on counter %0d", unit_counter_address(
                   i), clear_count[j] - clear_earlier[j], j);
        end
      end
      if (clear_cycle[i] != done_cycle + 1) begin
        errors++;
        $display("ERROR: clear pulse %0d in cycle %0d, access done in %0d", i, clear_cycle[i],
                 done_cycle);
      end
      unit_stat[i] = $urandom;
      expect_read(unit_counter_address(i), unit_stat[i]);
    end
    $display("INFO: unit counters checked");

    // Drop interrupts, bits 15:10 unused
    expect_write(16'h0020, 32'hFFFF_FFFF, 1'b0);
    expect_read(16'h0020, 32'h0);
    expect_write(16'h0024, 32'hFFFF_FFFF, 1'b0);
    expect_read(16'h0024, 32'h0003_03FF);
    expect_write(16'h0024, 32'h0001_0000, 1'b0);
    @(negedge clk);
    soft_drop_event = 1'b1;
    @(negedge clk);
    soft_drop_event = 1'b0;
    @(negedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $display("ERROR: irq from a disabled cause");
    end
    expect_read(16'h0020, 32'h0002_0000);
    @(negedge clk);
    report_drop_event = 1'b1;
    @(negedge clk);
    report_drop_event = 1'b0;
    @(negedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $display("ERROR: no irq from REPORT_DROPPED");
    end
    expect_read(16'h0020, 32'h0003_0000);
    expect_write(16'h0020, 32'h0001_0000, 1'b0);
    @(negedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $display("ERROR: irq after REPORT_DROPPED was cleared");
    end
    expect_read(16'h0020, 32'h0002_0000);

    // An event in the cycle of its clearing write stays set
    fork
      expect_write(16'h0020, 32'h0002_0000, 1'b0);
      begin
        do @(negedge clk); while (!(PSEL && PENABLE && PREADY));
        soft_drop_event = 1'b1;
        @(negedge clk);
        soft_drop_event = 1'b0;
      end
    join
    expect_read(16'h0020, 32'h0002_0000);
    expect_write(16'h0020, 32'h0002_0000, 1'b0);
    expect_read(16'h0020, 32'h0);
    expect_write(16'h0024, 32'h0, 1'b0);
    $display("INFO: drop interrupts checked");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

bind bmcd_csr bmcd_csr_checker csr_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .PSEL   (PSEL),
    .PENABLE(PENABLE),
    .PWRITE (PWRITE),
    .PADDR  (PADDR),
    .PWDATA (PWDATA),
    .PSTRB  (PSTRB),
    .PREADY (PREADY),
    .PRDATA (PRDATA),
    .PSLVERR(PSLVERR)
);
