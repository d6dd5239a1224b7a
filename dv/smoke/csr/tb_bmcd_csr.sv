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
      .check_req                 (1'b0),
      .check_address             (11'd0),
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

  int          clear_earlier[  18];

  logic [31:0] rdata;
  logic        error;
  int          waits;
  logic [15:0] term_model   [4096];
  logic [31:0] plan_model   [2048];

  initial begin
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

    // Reset values
    expect_read(16'h0000, 32'h424D_4344);
    expect_read(16'h0004, 32'h0000_0100);
    expect_read(16'h0008, 32'h0040_0010);
    expect_read(16'h0080, 32'h0000_1000);
    expect_read(16'h0100, 32'h0000_0C01);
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
    for (int k = 0; k < 4; k++)
    expect_write(16'h2000 + 16'(4 * (64 * k + 6)), {16'h0, h[64*k+6]}, 1'b0);
    check_row(6, 4'b0000, 1'b0);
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
