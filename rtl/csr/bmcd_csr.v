// Registers and protected memories

module bmcd_csr #(
    parameter integer BUILD_A = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         PSEL,
    input  wire         PENABLE,
    input  wire         PWRITE,
    input  wire [ 15:0] PADDR,
    input  wire [ 31:0] PWDATA,
    input  wire [  3:0] PSTRB,
    input  wire [  2:0] PPROT,
    output reg          PREADY,
    output reg  [ 31:0] PRDATA,
    output reg          PSLVERR,
    output wire         irq,
    output reg          cfg_dc_enable,
    output reg  [  4:0] cfg_dc_shift,
    output reg  [ 15:0] cfg_gain,
    output reg  [  5:0] cfg_sat_threshold,
    output reg  [  4:0] cfg_power_window,
    output reg          cfg_power_restart,
    output reg          stat_clear_in_saturated,
    output reg          stat_clear_out_saturated,
    output reg          stat_clear_beam_gaps,
    input  wire [ 31:0] stat_in_saturated,
    input  wire [ 31:0] stat_out_saturated,
    input  wire [ 31:0] stat_beam_gaps,
    input  wire [ 22:0] stat_power,
    input  wire [ 22:0] stat_peak,
    input  wire [ 63:0] plan_slot_enable,
    output reg  [ 63:0] slot_enable,
    input  wire         coef_req,
    input  wire [  4:0] coef_branch,
    output wire [255:0] coef_row,
    output wire         coef_error,
    input  wire         term_req,
    input  wire [ 11:0] term_index,
    output wire [ 15:0] term_freq,
    output wire         term_error,
    input  wire         phase_req,
    input  wire [  5:0] phase_slot,
    output wire [ 15:0] phase_word,
    output reg  [  5:0] cfg_n_ts,
    output reg  [  9:0] cfg_l_ts,
    output reg          commit_request,
    input  wire         shadow_bank,
    input  wire         issue_bank,
    input  wire         issue_req,
    input  wire [ 10:0] issue_address,
    output wire [ 31:0] issue_data,
    output wire         issue_error,
    input  wire         check_req,
    input  wire [ 10:0] check_address,
    output wire         check_grant,
    output wire [ 31:0] check_data,
    output wire         check_error,
    input  wire         status_pending,
    input  wire         status_passed,
    input  wire         status_locked,
    input  wire         status_taken,
    input  wire         status_erasing,
    input  wire         status_time_locked,
    input  wire         status_missed,
    input  wire [  7:0] status_frame,
    input  wire [  4:0] status_ts,
    input  wire [  5:0] status_n_ts,
    input  wire [  9:0] status_l_ts,
    input  wire [  4:0] status_reject_cause,
    input  wire [ 10:0] status_reject_entry,
    input  wire         event_missing,
    input  wire         event_early,
    input  wire         event_late,
    input  wire         event_commit_done,
    input  wire         event_commit_rejected,
    input  wire         event_descriptor,
    input  wire         event_erasure,
    output reg  [  4:0] cfg_half_window,
    output reg  [ 11:0] cfg_llr_scale,
    output reg  [  7:0] cfg_esn0_threshold,
    output reg  [  8:0] cfg_soft_sat_threshold,
    output wire         stat_clear_demod_bursts,
    output wire         stat_clear_demod_erased,
    output wire         stat_clear_demod_missed,
    output wire         stat_clear_soft_records,
    output wire         stat_clear_soft_overflow,
    output wire         stat_clear_soft_no_signal,
    output wire         stat_clear_soft_saturation,
    output wire         stat_clear_soft_plan_error,
    output wire         stat_clear_soft_relock,
    output wire         stat_clear_soft_dropped,
    input  wire [ 31:0] stat_demod_bursts,
    input  wire [ 31:0] stat_demod_erased,
    input  wire [ 31:0] stat_demod_missed,
    input  wire [ 31:0] stat_soft_records,
    input  wire [ 31:0] stat_soft_overflow,
    input  wire [ 31:0] stat_soft_no_signal,
    input  wire [ 31:0] stat_soft_saturation,
    input  wire [ 31:0] stat_soft_plan_error,
    input  wire [ 31:0] stat_soft_relock,
    input  wire [ 31:0] stat_soft_dropped,
    input  wire         stat_soft_drop_event,
    output reg  [ 15:0] cfg_signal_level,
    output reg  [  5:0] cfg_uw_threshold,
    output reg  [  7:0] cfg_period_frames,
    output wire         stat_clear_tmon_measured,
    output wire         stat_clear_tmon_no_monitor,
    output wire         stat_clear_tmon_no_signal,
    output wire         stat_clear_tmon_outside,
    output wire         stat_clear_tmon_lost,
    output wire         stat_clear_rpt_dropped,
    output wire         stat_clear_rpt_late,
    output wire         stat_clear_rpt_lost,
    input  wire [ 31:0] stat_tmon_measured,
    input  wire [ 31:0] stat_tmon_no_monitor,
    input  wire [ 31:0] stat_tmon_no_signal,
    input  wire [ 31:0] stat_tmon_outside,
    input  wire [ 31:0] stat_tmon_lost,
    input  wire [ 31:0] stat_rpt_dropped,
    input  wire [ 31:0] stat_rpt_late,
    input  wire [ 31:0] stat_rpt_lost,
    input  wire         stat_rpt_drop_event
);

  `include "bmcd_defs.vh"

  localparam [31:0] ID_VALUE = 32'h424D_4344;
  localparam integer VERSION = 1;
  localparam [9:0] LTS_MINIMUM = BMCD_LTS_MIN[9:0];
  localparam [4:0] DC_SHIFT_MIN = BMCD_DC_SHIFT_MIN[4:0];
  localparam [4:0] DC_SHIFT_MAX = BMCD_DC_SHIFT_MAX[4:0];
  localparam integer COUNTERS = 13;
  localparam integer INTERRUPTS = 18;
  localparam [INTERRUPTS-1:0] INT_IMPLEMENTED = 18'h3_03FF;
  localparam integer DEMOD_COUNTERS = 10;
  localparam integer MONITOR_COUNTERS = 8;
  localparam integer UNIT_COUNTERS = DEMOD_COUNTERS + MONITOR_COUNTERS;

  // Register words
  localparam [13:0] WORD_PLAN_UPSET_DATA = 14'h00B;
  localparam [13:0] WORD_PLAN_UPSET_CHECK = 14'h00C;
  localparam [13:0] WORD_PLAN_UPSET = 14'h00D;
  localparam [13:0] WORD_DEMOD_CFG = 14'h0C0;
  localparam [13:0] WORD_LLR_SCALE = 14'h0C1;
  localparam [13:0] WORD_ESN0_THRESHOLD = 14'h0C2;
  localparam [13:0] WORD_SOFT_SAT_THRESHOLD = 14'h0C3;
  localparam [13:0] WORD_DEMOD_COUNTERS = 14'h0D0;
  localparam [13:0] WORD_SIGNAL_LEVEL = 14'h100;
  localparam [13:0] WORD_UW_THRESHOLD = 14'h101;
  localparam [13:0] WORD_PERIOD_FRAMES = 14'h102;
  localparam [13:0] WORD_MONITOR_COUNTERS = 14'h110;

  // Memory targets
  localparam [2:0] TARGET_REG = 3'd0;
  localparam [2:0] TARGET_PHASE = 3'd1;
  localparam [2:0] TARGET_COEF = 3'd2;
  localparam [2:0] TARGET_PLAN = 3'd3;
  localparam [2:0] TARGET_TERM = 3'd4;
  localparam [2:0] TARGET_UPSET = 3'd5;

  // Interrupt causes
  localparam integer INT_COMMIT_DONE = 0;
  localparam integer INT_COMMIT_REJECTED = 1;
  localparam integer INT_STROBE_MISSING = 2;
  localparam integer INT_STROBE_EARLY = 3;
  localparam integer INT_STROBE_LATE = 4;
  localparam integer INT_PLAN_UNCORRECTABLE = 5;
  localparam integer INT_COEF_UNCORRECTABLE = 6;
  localparam integer INT_TERM_UNCORRECTABLE = 7;
  localparam integer INT_ECC_CORRECTED = 8;
  localparam integer INT_SWEEP_DONE = 9;
  localparam integer INT_REPORT_DROPPED = 16;
  localparam integer INT_RECORD_DROPPED = 17;

  reg  [              2:0] target_reg;
  reg                      access_reg;
  reg                      write_reg;
  reg  [             13:0] word_reg;
  reg  [             31:0] wdata_reg;
  reg                      mem_req_reg;
  reg  [   INTERRUPTS-1:0] int_status_reg;
  reg  [   INTERRUPTS-1:0] int_enable_reg;
  reg  [              1:0] ecc_inject_reg;
  reg  [             31:0] upset_data_reg;
  reg  [              6:0] upset_check_reg;
  reg  [             10:0] upset_entry_reg;
  reg                      upset_bank_reg;
  reg  [             15:0] scrub_period_reg;
  reg  [             15:0] scrub_count_reg;
  reg  [              1:0] scrub_target_reg;
  reg  [             63:0] force_on_reg;
  reg  [             63:0] force_off_reg;
  reg  [             31:0] counter_reg          [0:COUNTERS-1];
  reg  [             11:0] plan_error_reg;
  reg  [             11:0] term_error_reg;
  reg                      sweep_seen_reg;
  reg  [              5:0] phase_sweep_reg;
  reg                      phase_sweep_busy_reg;
  reg                      phase_apb_reg;
  reg  [              2:0] issue_bank_pipe_reg;
  reg  [              2:0] check_bank_pipe_reg;
  reg  [UNIT_COUNTERS-1:0] unit_clear_reg;

  wire                     setup;
  wire                     transfer_done;
  wire [             13:0] word;
  wire [             31:0] strobe_mask;
  wire [             31:0] merged;
  wire [              2:0] target;
  wire                     upset_start;
  wire                     reg_hit;
  wire                     reg_read_only;
  wire [             31:0] reg_value;
  wire                     reg_refused;
  wire                     mem_refused;
  wire                     sweep_busy;
  wire                     reg_write;
  wire                     scrub_tick;
  wire [              3:0] scrub_wrap;
  wire [              1:0] bank_sweep;
  wire                     coef_sweep;
  wire                     term_sweep;
  wire [              1:0] bank_done;
  wire [             31:0] bank_rdata           [         0:1];
  wire [              1:0] bank_double;
  wire [              1:0] bank_single;
  wire [              1:0] bank_read_double;
  wire [             10:0] bank_error_address   [         0:1];
  wire [             31:0] bank_unit_data       [         0:1];
  wire [              1:0] bank_unit_double;
  wire [             31:0] bank_aux_data        [         0:1];
  wire [              1:0] bank_aux_double;
  wire [              1:0] bank_aux_grant;
  wire [              1:0] bank_upset_done;
  wire                     coef_done;
  wire [             15:0] coef_rdata;
  wire                     coef_double;
  wire                     coef_single;
  wire                     coef_read_double;
  wire [              4:0] coef_error_row;
  wire [              1:0] coef_error_codeword;
  wire                     term_done;
  wire [             15:0] term_rdata;
  wire                     term_double;
  wire                     term_single;
  wire                     term_read_double;
  wire [             11:0] term_error_address;
  wire                     term_aux_grant;
  wire [             15:0] term_aux_data;
  wire                     term_aux_double;
  wire                     term_upset_done;
  wire [             15:0] phase_read_data;
  wire                     phase_done;
  wire                     mem_done;
  wire [             31:0] mem_rdata;
  wire                     mem_double;
  wire [     COUNTERS-1:0] counter_clear;
  wire [              1:0] counter_add          [0:COUNTERS-1];
  wire [   INTERRUPTS-1:0] int_set;
  genvar index;

  // Address decode
  assign setup = PSEL & ~PENABLE;
  assign word = PADDR[15:2];
  assign target = (PADDR[15:12] == 4'h0) ? TARGET_REG : (PADDR[15:8] == 8'h10) ? TARGET_PHASE :
      (PADDR[15:11] == 5'b0010_0) ? TARGET_COEF : (PADDR[15:13] == 3'b010) ? TARGET_PLAN :
      (PADDR[15:14] == 2'b10) ? TARGET_TERM : 3'd7;
  assign strobe_mask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
  assign merged = (reg_value & ~strobe_mask) | (PWDATA & strobe_mask);
  assign sweep_busy = |bank_sweep | coef_sweep | term_sweep | phase_sweep_busy_reg;

  // Register values
  bmcd_csr_regs_read regs_read (
      .word(word),
      .id_value(ID_VALUE),
      .build_value({16'd0, VERSION[7:0], 7'd0, BUILD_A != 0}),
      .frame_cfg({6'd0, cfg_l_ts, 10'd0, cfg_n_ts}),
      .frame_active({6'd0, status_l_ts, 10'd0, status_n_ts}),
      .plan_status({
        5'd0,
        status_reject_entry,
        3'd0,
        status_reject_cause,
        2'd0,
        status_erasing,
        ~shadow_bank,
        status_taken,
        status_locked,
        status_passed,
        status_pending
      }),
      .time_status({11'd0, status_ts, status_frame, 6'd0, status_missed, status_time_locked}),
      .int_status({{(32 - INTERRUPTS) {1'b0}}, int_status_reg}),
      .int_enable({{(32 - INTERRUPTS) {1'b0}}, int_enable_reg}),
      .ecc_inject({30'd0, ecc_inject_reg}),
      .plan_upset_data(upset_data_reg),
      .plan_upset_check({25'd0, upset_check_reg}),
      .plan_upset({21'd0, upset_entry_reg}),
      .counters({
        counter_reg[12],
        counter_reg[11],
        counter_reg[10],
        counter_reg[9],
        counter_reg[8],
        counter_reg[7],
        counter_reg[6],
        counter_reg[5],
        counter_reg[4],
        counter_reg[3],
        counter_reg[2],
        counter_reg[1],
        counter_reg[0]
      }),
      .scrub_period({16'd0, scrub_period_reg}),
      .mem_status({31'd0, sweep_busy}),
      .coef_error_row({22'd0, coef_error_codeword, 3'd0, coef_error_row}),
      .plan_error_address({20'd0, plan_error_reg}),
      .term_error_address({20'd0, term_error_reg}),
      .in_cfg({19'd0, cfg_dc_shift, 7'd0, cfg_dc_enable}),
      .in_gain({16'd0, cfg_gain}),
      .in_sat_threshold({26'd0, cfg_sat_threshold}),
      .in_power({27'd0, cfg_power_window}),
      .in_saturated(stat_in_saturated),
      .out_saturated(stat_out_saturated),
      .beam_gaps(stat_beam_gaps),
      .power({9'd0, stat_power}),
      .peak({9'd0, stat_peak}),
      .force_on(force_on_reg),
      .force_off(force_off_reg),
      .slot_enable(slot_enable),
      .demod_cfg({27'd0, cfg_half_window}),
      .llr_scale({20'd0, cfg_llr_scale}),
      .esn0_threshold({24'd0, cfg_esn0_threshold}),
      .soft_sat_threshold({23'd0, cfg_soft_sat_threshold}),
      .demod_counters({
        stat_soft_dropped,
        stat_soft_relock,
        stat_soft_plan_error,
        stat_soft_saturation,
        stat_soft_no_signal,
        stat_soft_overflow,
        stat_soft_records,
        stat_demod_missed,
        stat_demod_erased,
        stat_demod_bursts
      }),
      .signal_level({16'd0, cfg_signal_level}),
      .uw_threshold({26'd0, cfg_uw_threshold}),
      .period_frames({24'd0, cfg_period_frames}),
      .monitor_counters({
        stat_rpt_lost,
        stat_rpt_late,
        stat_rpt_dropped,
        stat_tmon_lost,
        stat_tmon_outside,
        stat_tmon_no_signal,
        stat_tmon_no_monitor,
        stat_tmon_measured
      }),
      .hit(reg_hit),
      .read_only(reg_read_only),
      .value(reg_value)
  );

  // Refusals known at setup
  assign reg_refused = ~reg_hit | (PWRITE & reg_read_only) |
      (PWRITE & (word == 14'h002) & (status_locked | (merged[5:0] == 6'd0) |
      (merged[5:0] > 6'd32) | (merged[25:16] < LTS_MINIMUM))) |
      (PWRITE & (word == 14'h004) & status_locked) |
      (PWRITE & (word == WORD_PLAN_UPSET) & merged[31] & status_locked) |
      (PWRITE & (word == 14'h040) & ((merged[12:8] < DC_SHIFT_MIN) | (merged[12:8] > DC_SHIFT_MAX)));
  assign mem_refused = (target == 3'd7) | (target != TARGET_PHASE & target != TARGET_COEF &
      target != TARGET_PLAN & target != TARGET_TERM) |
      (PWRITE & (PSTRB != 4'hF)) | (PWRITE & (target == TARGET_PLAN) & status_locked);

  // An upset write waits for the bank like a table access
  assign upset_start = PWRITE & (word == WORD_PLAN_UPSET) & merged[31] & ~reg_refused;

  // APB transfer
  assign transfer_done = PSEL & PENABLE & PREADY;
  assign reg_write = transfer_done & write_reg &
      ((target_reg == TARGET_REG) | (target_reg == TARGET_UPSET)) & ~PSLVERR;

  always @(posedge clk) begin
    if (!rst_n) begin
      PREADY <= 1'b0;
      PRDATA <= 32'd0;
      PSLVERR <= 1'b0;
      target_reg <= TARGET_REG;
      access_reg <= 1'b0;
      write_reg <= 1'b0;
      word_reg <= 14'd0;
      wdata_reg <= 32'd0;
      mem_req_reg <= 1'b0;
      upset_bank_reg <= 1'b0;
    end else begin
      if (transfer_done) begin
        PREADY <= 1'b0;
        PSLVERR <= 1'b0;
        access_reg <= 1'b0;
      end
      if (setup & ~access_reg) begin
        access_reg <= 1'b1;
        write_reg <= PWRITE;
        word_reg <= word;
        target_reg <= target;
        wdata_reg <= (target != TARGET_REG) ? PWDATA : (word == 14'h008) ? (PWDATA & strobe_mask) :
            merged;
        if (target == TARGET_REG & upset_start) begin
          target_reg <= TARGET_UPSET;
          upset_bank_reg <= ~shadow_bank;
          mem_req_reg <= 1'b1;
        end else if (target == TARGET_REG) begin
          PREADY  <= 1'b1;
          PSLVERR <= reg_refused;
          PRDATA  <= (reg_refused | PWRITE) ? 32'd0 : reg_value;
        end else if (mem_refused) begin
          PREADY  <= 1'b1;
          PSLVERR <= 1'b1;
          PRDATA  <= 32'd0;
        end else begin
          mem_req_reg <= 1'b1;
        end
      end
      if (mem_req_reg & mem_done) begin
        mem_req_reg <= 1'b0;
        PREADY <= 1'b1;
        PSLVERR <= ~write_reg & mem_double;
        PRDATA <= write_reg ? 32'd0 : mem_rdata;
      end
    end
  end

  // Memory completion
  assign mem_done = (target_reg == TARGET_PHASE) ? phase_done :
      (target_reg == TARGET_COEF) ? coef_done : (target_reg == TARGET_PLAN) ?
      bank_done[shadow_bank] : (target_reg == TARGET_UPSET) ? bank_upset_done[upset_bank_reg] :
      term_done;
  assign mem_rdata = (target_reg == TARGET_PHASE) ? {16'd0, phase_read_data} :
      (target_reg == TARGET_COEF) ? {16'd0, coef_rdata} : (target_reg == TARGET_PLAN) ?
      bank_rdata[shadow_bank] : {16'd0, term_rdata};
  assign mem_double = (target_reg == TARGET_COEF) ? coef_double : (target_reg == TARGET_PLAN) ?
      bank_double[shadow_bank] : (target_reg == TARGET_TERM) ? term_double : 1'b0;

  // Plan banks
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_bank
      bmcd_csr_ecc_ram #(
          .DATA_W      (32),
          .DEPTH       (2048),
          .ADDR_W      (11),
          .UNIT_LATENCY(3)
      ) bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .sweep_busy   (bank_sweep[index]),
          .unit_req     (issue_req & (issue_bank == index)),
          .unit_address (issue_address),
          .unit_data    (bank_unit_data[index]),
          .unit_double  (bank_unit_double[index]),
          .aux_req      (check_req & (shadow_bank == index)),
          .aux_address  (check_address),
          .aux_grant    (bank_aux_grant[index]),
          .aux_data     (bank_aux_data[index]),
          .aux_double   (bank_aux_double[index]),
          .apb_req      (mem_req_reg & (target_reg == TARGET_PLAN) & (shadow_bank == index)),
          .apb_write    (write_reg),
          .apb_address  (word_reg[10:0]),
          .apb_wdata    (wdata_reg),
          .apb_flip     (ecc_inject_reg),
          .apb_done     (bank_done[index]),
          .apb_rdata    (bank_rdata[index]),
          .apb_double   (bank_double[index]),
          .upset_req    (mem_req_reg & (target_reg == TARGET_UPSET) & (upset_bank_reg == index)),
          .upset_address(wdata_reg[10:0]),
          .upset_mask   ({upset_check_reg, upset_data_reg}),
          .upset_done   (bank_upset_done[index]),
          .scrub_tick   (scrub_tick & (scrub_target_reg == index)),
          .scrub_wrap   (scrub_wrap[index]),
          .read_single  (bank_single[index]),
          .read_double  (bank_read_double[index]),
          .read_address (bank_error_address[index])
      );
    end
  endgenerate

  // Route plan reads by the bank they went to
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_bank_pipe_reg <= 3'd0;
      check_bank_pipe_reg <= 3'd0;
    end else begin
      issue_bank_pipe_reg <= {issue_bank_pipe_reg[1:0], issue_bank};
      check_bank_pipe_reg <= {check_bank_pipe_reg[1:0], shadow_bank};
    end
  end

  assign issue_data  = bank_unit_data[issue_bank_pipe_reg[2]];
  assign issue_error = bank_unit_double[issue_bank_pipe_reg[2]];
  assign check_grant = bank_aux_grant[shadow_bank];
  assign check_data  = bank_aux_data[check_bank_pipe_reg[2]];
  assign check_error = bank_aux_double[check_bank_pipe_reg[2]];

  // Coefficient memory
  bmcd_csr_coef_ram coef (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_busy    (coef_sweep),
      .coef_req      (coef_req),
      .coef_branch   (coef_branch),
      .coef_row      (coef_row),
      .coef_error    (coef_error),
      .apb_req       (mem_req_reg & (target_reg == TARGET_COEF)),
      .apb_write     (write_reg),
      .apb_index     (word_reg[8:0]),
      .apb_wdata     (wdata_reg[15:0]),
      .apb_flip      (ecc_inject_reg),
      .apb_done      (coef_done),
      .apb_rdata     (coef_rdata),
      .apb_double    (coef_double),
      .scrub_tick    (scrub_tick & (scrub_target_reg == 2'd2)),
      .scrub_wrap    (scrub_wrap[2]),
      .read_single   (coef_single),
      .read_double   (coef_read_double),
      .error_row     (coef_error_row),
      .error_codeword(coef_error_codeword)
  );

  // Terminal frequency table
  bmcd_csr_ecc_ram #(
      .DATA_W      (16),
      .DEPTH       (4096),
      .ADDR_W      (12),
      .UNIT_LATENCY(BMCD_TERM_LATENCY)
  ) term (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_busy   (term_sweep),
      .unit_req     (term_req),
      .unit_address (term_index),
      .unit_data    (term_freq),
      .unit_double  (term_error),
      .aux_req      (1'b0),
      .aux_address  (12'd0),
      .aux_grant    (term_aux_grant),
      .aux_data     (term_aux_data),
      .aux_double   (term_aux_double),
      .apb_req      (mem_req_reg & (target_reg == TARGET_TERM)),
      .apb_write    (write_reg),
      .apb_address  (word_reg[11:0]),
      .apb_wdata    (wdata_reg[15:0]),
      .apb_flip     (ecc_inject_reg),
      .apb_done     (term_done),
      .apb_rdata    (term_rdata),
      .apb_double   (term_double),
      .upset_req    (1'b0),
      .upset_address(12'd0),
      .upset_mask   (22'd0),
      .upset_done   (term_upset_done),
      .scrub_tick   (scrub_tick & (scrub_target_reg == 2'd3)),
      .scrub_wrap   (scrub_wrap[3]),
      .read_single  (term_single),
      .read_double  (term_read_double),
      .read_address (term_error_address)
  );

  // Slot phase table
  wire phase_apb_read = mem_req_reg & (target_reg == TARGET_PHASE) & ~write_reg & ~phase_req &
      ~phase_apb_reg & ~phase_sweep_busy_reg;
  wire phase_apb_write = mem_req_reg & (target_reg == TARGET_PHASE) & write_reg &
      ~phase_apb_reg & ~phase_sweep_busy_reg;
  reg phase_valid_reg;

  bmcd_ram_1r1w #(
      .DEPTH     (64),
      .WIDTH     (16),
      .OUTPUT_REG(0)
  ) phase (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (phase_req | phase_apb_read),
      .read_address (phase_req ? phase_slot : word_reg[5:0]),
      .read_data    (phase_read_data),
      .write_enable (phase_sweep_busy_reg | phase_apb_write),
      .write_address(phase_sweep_busy_reg ? phase_sweep_reg : word_reg[5:0]),
      .write_data   (phase_sweep_busy_reg ? 16'd0 : wdata_reg[15:0])
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_sweep_reg <= 6'd0;
      phase_sweep_busy_reg <= 1'b1;
      phase_apb_reg <= 1'b0;
      phase_valid_reg <= 1'b0;
    end else begin
      if (phase_sweep_busy_reg) begin
        phase_sweep_reg <= phase_sweep_reg + 1'b1;
        phase_sweep_busy_reg <= ~&phase_sweep_reg;
      end
      phase_apb_reg   <= phase_apb_read | phase_apb_write;
      phase_valid_reg <= phase_req & ~phase_sweep_busy_reg;
    end
  end

  assign phase_done = phase_apb_reg;
  assign phase_word = phase_valid_reg ? phase_read_data : 16'd0;

  // Scrubber pacing
  assign scrub_tick = (scrub_period_reg != 16'd0) & (scrub_count_reg == 16'd0) & ~sweep_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_count_reg  <= 16'd0;
      scrub_target_reg <= 2'd0;
    end else begin
      scrub_count_reg <= (scrub_count_reg == 16'd0) ? scrub_period_reg - 1'b1 : scrub_count_reg - 1'b1;
      if (scrub_wrap[scrub_target_reg]) begin
        scrub_target_reg <= scrub_target_reg + 1'b1;
      end
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_n_ts <= 6'd16;
      cfg_l_ts <= 10'd64;
      commit_request <= 1'b0;
      int_enable_reg <= {INTERRUPTS{1'b0}};
      ecc_inject_reg <= 2'd0;
      upset_data_reg <= 32'd0;
      upset_check_reg <= 7'd0;
      upset_entry_reg <= 11'd0;
      scrub_period_reg <= 16'h1000;
      force_on_reg <= 64'd0;
      force_off_reg <= 64'd0;
      cfg_dc_enable <= 1'b1;
      cfg_dc_shift <= DC_SHIFT_MIN;
      cfg_gain <= 16'h1000;
      cfg_sat_threshold <= 6'd8;
      cfg_power_window <= 5'd16;
      cfg_power_restart <= 1'b0;
      stat_clear_in_saturated <= 1'b0;
      stat_clear_out_saturated <= 1'b0;
      stat_clear_beam_gaps <= 1'b0;
      cfg_half_window <= 5'd16;
      cfg_llr_scale <= 12'd1024;
      cfg_esn0_threshold <= 8'd0;
      cfg_soft_sat_threshold <= 9'd256;
      cfg_signal_level <= 16'd64;
      cfg_uw_threshold <= 6'd6;
      cfg_period_frames <= 8'd4;
    end else begin
      commit_request <= reg_write & (word_reg == 14'h004) & wdata_reg[0];
      cfg_power_restart <= reg_write & (word_reg == 14'h043) & wdata_reg[8];
      stat_clear_in_saturated <= reg_write & (word_reg == 14'h044);
      stat_clear_out_saturated <= reg_write & (word_reg == 14'h045);
      stat_clear_beam_gaps <= reg_write & (word_reg == 14'h046);
      if (reg_write) begin
        case (word_reg)
          14'h002: begin
            cfg_n_ts <= wdata_reg[5:0];
            cfg_l_ts <= wdata_reg[25:16];
          end
          14'h009: int_enable_reg <= wdata_reg[INTERRUPTS-1:0] & INT_IMPLEMENTED;
          14'h00A: ecc_inject_reg <= wdata_reg[1:0];
          WORD_PLAN_UPSET_DATA: upset_data_reg <= wdata_reg;
          WORD_PLAN_UPSET_CHECK: upset_check_reg <= wdata_reg[6:0];
          WORD_PLAN_UPSET: upset_entry_reg <= wdata_reg[10:0];
          14'h020: scrub_period_reg <= wdata_reg[15:0];
          14'h040: begin
            cfg_dc_enable <= wdata_reg[0];
            cfg_dc_shift  <= wdata_reg[12:8];
          end
          14'h041: cfg_gain <= wdata_reg[15:0];
          14'h042: cfg_sat_threshold <= wdata_reg[5:0];
          14'h043: cfg_power_window <= wdata_reg[4:0];
          14'h080: force_on_reg[31:0] <= wdata_reg;
          14'h081: force_on_reg[63:32] <= wdata_reg;
          14'h082: force_off_reg[31:0] <= wdata_reg;
          14'h083: force_off_reg[63:32] <= wdata_reg;
          WORD_DEMOD_CFG: cfg_half_window <= wdata_reg[4:0];
          WORD_LLR_SCALE: cfg_llr_scale <= wdata_reg[11:0];
          WORD_ESN0_THRESHOLD: cfg_esn0_threshold <= wdata_reg[7:0];
          WORD_SOFT_SAT_THRESHOLD: cfg_soft_sat_threshold <= wdata_reg[8:0];
          WORD_SIGNAL_LEVEL: cfg_signal_level <= wdata_reg[15:0];
          WORD_UW_THRESHOLD: cfg_uw_threshold <= wdata_reg[5:0];
          WORD_PERIOD_FRAMES: cfg_period_frames <= wdata_reg[7:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Slot-enable vector
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_enable <= 64'd0;
    end else begin
      slot_enable <= (plan_slot_enable | force_on_reg) & ~force_off_reg;
    end
  end

  // Clear pulses to the unit counters
  generate
    for (index = 0; index < UNIT_COUNTERS; index = index + 1) begin : g_unit_clear
      localparam integer CLEAR_INDEX = (index < DEMOD_COUNTERS) ? index : index - DEMOD_COUNTERS;
      localparam [13:0] CLEAR_BASE = (index < DEMOD_COUNTERS) ? WORD_DEMOD_COUNTERS :
          WORD_MONITOR_COUNTERS;
      localparam [13:0] CLEAR_WORD = CLEAR_BASE + CLEAR_INDEX[13:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          unit_clear_reg[index] <= 1'b0;
        end else begin
          unit_clear_reg[index] <= reg_write & (word_reg == CLEAR_WORD);
        end
      end
    end
  endgenerate

  assign stat_clear_demod_bursts = unit_clear_reg[0];
  assign stat_clear_demod_erased = unit_clear_reg[1];
  assign stat_clear_demod_missed = unit_clear_reg[2];
  assign stat_clear_soft_records = unit_clear_reg[3];
  assign stat_clear_soft_overflow = unit_clear_reg[4];
  assign stat_clear_soft_no_signal = unit_clear_reg[5];
  assign stat_clear_soft_saturation = unit_clear_reg[6];
  assign stat_clear_soft_plan_error = unit_clear_reg[7];
  assign stat_clear_soft_relock = unit_clear_reg[8];
  assign stat_clear_soft_dropped = unit_clear_reg[9];
  assign stat_clear_tmon_measured = unit_clear_reg[10];
  assign stat_clear_tmon_no_monitor = unit_clear_reg[11];
  assign stat_clear_tmon_no_signal = unit_clear_reg[12];
  assign stat_clear_tmon_outside = unit_clear_reg[13];
  assign stat_clear_tmon_lost = unit_clear_reg[14];
  assign stat_clear_rpt_dropped = unit_clear_reg[15];
  assign stat_clear_rpt_late = unit_clear_reg[16];
  assign stat_clear_rpt_lost = unit_clear_reg[17];

  // Interrupts, set wins over clear
  assign int_set[INT_COMMIT_DONE] = event_commit_done;
  assign int_set[INT_COMMIT_REJECTED] = event_commit_rejected;
  assign int_set[INT_STROBE_MISSING] = event_missing;
  assign int_set[INT_STROBE_EARLY] = event_early;
  assign int_set[INT_STROBE_LATE] = event_late;
  assign int_set[INT_PLAN_UNCORRECTABLE] = |bank_read_double;
  assign int_set[INT_COEF_UNCORRECTABLE] = coef_read_double;
  assign int_set[INT_TERM_UNCORRECTABLE] = term_read_double;
  assign int_set[INT_ECC_CORRECTED] = |bank_single | coef_single | term_single;
  assign int_set[INT_SWEEP_DONE] = ~sweep_busy & ~sweep_seen_reg;
  assign int_set[15:10] = 6'd0;
  assign int_set[INT_REPORT_DROPPED] = stat_rpt_drop_event;
  assign int_set[INT_RECORD_DROPPED] = stat_soft_drop_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INTERRUPTS{1'b0}};
      sweep_seen_reg <= 1'b0;
      plan_error_reg <= 12'd0;
      term_error_reg <= 12'd0;
    end else begin
      sweep_seen_reg <= sweep_seen_reg | ~sweep_busy;
      int_status_reg <= (int_status_reg & ~((reg_write && word_reg == 14'h008) ?
          wdata_reg[INTERRUPTS-1:0] : {INTERRUPTS{1'b0}})) | int_set;
      if (bank_read_double[0]) begin
        plan_error_reg <= {1'b0, bank_error_address[0]};
      end else if (bank_read_double[1]) begin
        plan_error_reg <= {1'b1, bank_error_address[1]};
      end
      if (term_read_double) begin
        term_error_reg <= term_error_address;
      end
    end
  end

  assign irq = |(int_status_reg & int_enable_reg);

  // Event counters, clear on write
  assign counter_add[0] = {1'b0, event_missing};
  assign counter_add[1] = {1'b0, event_early};
  assign counter_add[2] = {1'b0, event_late};
  assign counter_add[3] = {1'b0, event_commit_done};
  assign counter_add[4] = {1'b0, event_commit_rejected};
  assign counter_add[5] = {1'b0, event_descriptor};
  assign counter_add[6] = {1'b0, event_erasure};
  assign counter_add[7] = {1'b0, bank_single[0]} + {1'b0, bank_single[1]};
  assign counter_add[8] = {1'b0, bank_read_double[0]} + {1'b0, bank_read_double[1]};
  assign counter_add[9] = {1'b0, coef_single};
  assign counter_add[10] = {1'b0, coef_read_double};
  assign counter_add[11] = {1'b0, term_single};
  assign counter_add[12] = {1'b0, term_read_double};

  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      localparam [13:0] COUNTER_WORD = 14'h010 + index;
      wire [32:0] sum = {1'b0, counter_reg[index]} + {31'd0, counter_add[index]};

      assign counter_clear[index] = reg_write & (word_reg == COUNTER_WORD);

      always @(posedge clk) begin
        if (!rst_n) begin
          counter_reg[index] <= 32'd0;
        end else if (counter_clear[index]) begin
          counter_reg[index] <= {30'd0, counter_add[index]};
        end else if (sum[32]) begin
          counter_reg[index] <= 32'hFFFF_FFFF;
        end else begin
          counter_reg[index] <= sum[31:0];
        end
      end
    end
  endgenerate

  // Protection, byte offset and the unused terminal read port
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    PPROT, PADDR[1:0], term_aux_grant, term_aux_data, term_aux_double, term_upset_done
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
