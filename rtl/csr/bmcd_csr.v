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
    output wire         cfg_dc_enable,
    output wire [  4:0] cfg_dc_shift,
    output wire [ 15:0] cfg_gain,
    output wire [  5:0] cfg_sat_threshold,
    output wire [  4:0] cfg_power_window,
    output wire         cfg_power_restart,
    output wire         stat_clear_in_saturated,
    output wire         stat_clear_out_saturated,
    output wire         stat_clear_beam_gaps,
    input  wire [ 31:0] stat_in_saturated,
    input  wire [ 31:0] stat_out_saturated,
    input  wire [ 31:0] stat_beam_gaps,
    input  wire [ 22:0] stat_power,
    input  wire [ 22:0] stat_peak,
    input  wire [ 63:0] plan_slot_enable,
    input  wire [ 63:0] plan_slot_enable_early,
    output wire [ 63:0] slot_enable,
    output wire [ 63:0] slot_idle,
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
    output wire [  5:0] cfg_n_ts,
    output wire [  9:0] cfg_l_ts,
    output wire         commit_request,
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
    output wire [  4:0] cfg_half_window,
    output wire [ 11:0] cfg_llr_scale,
    output wire [  7:0] cfg_esn0_threshold,
    output wire [  8:0] cfg_soft_sat_threshold,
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
    output wire [ 15:0] cfg_signal_level,
    output wire [  5:0] cfg_uw_threshold,
    output wire [  7:0] cfg_period_frames,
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

  // Tables in the order of table_req
  localparam integer TABLE_PHASE = 0;
  localparam integer TABLE_COEF = 1;
  localparam integer TABLE_PLAN = 2;
  localparam integer TABLE_TERM = 3;
  localparam integer TABLE_UPSET = 4;

  reg  [ 15:0] scrub_count_reg;
  reg  [  1:0] scrub_target_reg;

  wire [  1:0] ecc_inject;
  wire [ 31:0] upset_data;
  wire [  6:0] upset_check;
  wire [ 10:0] upset_entry;
  wire [ 15:0] scrub_period;
  wire [ 63:0] force_on;
  wire [ 63:0] force_off;
  wire [ 13:0] word;
  wire         write_reg;
  wire [ 13:0] word_reg;
  wire [ 31:0] wdata_reg;
  wire         upset_bank_reg;
  wire [  4:0] table_req;
  wire [  4:0] table_finished;
  wire         table_done;
  wire [ 31:0] table_rdata;
  wire         table_double;
  wire [  1:0] bank_scrub_tick;
  wire         reg_hit;
  wire         reg_read_only;
  wire [ 31:0] reg_value;
  wire         sweep_busy;
  wire         reg_write;
  wire         scrub_tick;
  wire [  3:0] scrub_wrap;
  wire [  1:0] bank_sweep;
  wire         coef_sweep;
  wire         phase_sweep;
  wire         plan_done;
  wire [ 31:0] plan_rdata;
  wire         plan_double;
  wire         upset_done;
  wire [ 10:0] plan_error_address_0;
  wire [ 10:0] plan_error_address_1;
  wire [ 15:0] phase_rdata;
  wire         phase_done;
  wire [ 31:0] int_status;
  wire [ 31:0] int_enable;
  wire [415:0] counters;
  wire [ 11:0] plan_error_address;
  wire [ 11:0] term_error_address;
  wire [ 17:0] unit_clear;
  wire         term_sweep;
  wire [  1:0] bank_single;
  wire [  1:0] bank_read_double;
  wire         coef_done;
  wire [ 15:0] coef_rdata;
  wire         coef_double;
  wire         coef_single;
  wire         coef_read_double;
  wire [  4:0] coef_error_row;
  wire [  1:0] coef_error_codeword;
  wire         term_done;
  wire [ 15:0] term_rdata;
  wire         term_double;
  wire         term_single;
  wire         term_read_double;
  wire [ 11:0] term_read_address;
  wire         term_aux_grant;
  wire [ 15:0] term_aux_data;
  wire         term_aux_double;
  wire         term_upset_done;

  assign sweep_busy = |bank_sweep | coef_sweep | term_sweep | phase_sweep;

  // APB slave
  bmcd_csr_apb apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .PSEL          (PSEL),
      .PENABLE       (PENABLE),
      .PWRITE        (PWRITE),
      .PADDR         (PADDR),
      .PWDATA        (PWDATA),
      .PSTRB         (PSTRB),
      .PREADY        (PREADY),
      .PRDATA        (PRDATA),
      .PSLVERR       (PSLVERR),
      .address_word  (word),
      .reg_hit       (reg_hit),
      .reg_read_only (reg_read_only),
      .reg_value     (reg_value),
      .status_locked (status_locked),
      .shadow_bank   (shadow_bank),
      .reg_write     (reg_write),
      .write_reg     (write_reg),
      .word_reg      (word_reg),
      .wdata_reg     (wdata_reg),
      .upset_bank_reg(upset_bank_reg),
      .table_req     (table_req),
      .table_done    (table_done),
      .table_rdata   (table_rdata),
      .table_double  (table_double)
  );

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
      .int_status(int_status),
      .int_enable(int_enable),
      .ecc_inject({30'd0, ecc_inject}),
      .plan_upset_data(upset_data),
      .plan_upset_check({25'd0, upset_check}),
      .plan_upset({21'd0, upset_entry}),
      .counters(counters),
      .scrub_period({16'd0, scrub_period}),
      .mem_status({31'd0, sweep_busy}),
      .coef_error_row({22'd0, coef_error_codeword, 3'd0, coef_error_row}),
      .plan_error_address({20'd0, plan_error_address}),
      .term_error_address({20'd0, term_error_address}),
      .in_cfg({19'd0, cfg_dc_shift, 7'd0, cfg_dc_enable}),
      .in_gain({16'd0, cfg_gain}),
      .in_sat_threshold({26'd0, cfg_sat_threshold}),
      .in_power({27'd0, cfg_power_window}),
      .in_saturated(stat_in_saturated),
      .out_saturated(stat_out_saturated),
      .beam_gaps(stat_beam_gaps),
      .power({9'd0, stat_power}),
      .peak({9'd0, stat_peak}),
      .force_on(force_on),
      .force_off(force_off),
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

  // Table completion
  assign table_finished = {upset_done, term_done, plan_done, coef_done, phase_done};
  assign table_done = |(table_req & table_finished);
  assign table_rdata = ({32{table_req[TABLE_PHASE]}} & {16'd0, phase_rdata}) |
      ({32{table_req[TABLE_COEF]}} & {16'd0, coef_rdata}) |
      ({32{table_req[TABLE_PLAN]}} & plan_rdata) |
      ({32{table_req[TABLE_TERM]}} & {16'd0, term_rdata});
  assign table_double = (table_req[TABLE_COEF] & coef_double) |
      (table_req[TABLE_PLAN] & plan_double) | (table_req[TABLE_TERM] & term_double);

  // Plan banks
  bmcd_csr_plan_banks plan_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_busy     (bank_sweep),
      .shadow_bank    (shadow_bank),
      .issue_bank     (issue_bank),
      .issue_req      (issue_req),
      .issue_address  (issue_address),
      .issue_data     (issue_data),
      .issue_error    (issue_error),
      .check_req      (check_req),
      .check_address  (check_address),
      .check_grant    (check_grant),
      .check_data     (check_data),
      .check_error    (check_error),
      .apb_req        (table_req[TABLE_PLAN]),
      .apb_write      (write_reg),
      .apb_address    (word_reg[10:0]),
      .apb_wdata      (wdata_reg),
      .apb_flip       (ecc_inject),
      .apb_done       (plan_done),
      .apb_rdata      (plan_rdata),
      .apb_double     (plan_double),
      .upset_req      (table_req[TABLE_UPSET]),
      .upset_bank     (upset_bank_reg),
      .upset_address  (wdata_reg[10:0]),
      .upset_mask     ({upset_check, upset_data}),
      .upset_done     (upset_done),
      .scrub_tick     (bank_scrub_tick),
      .scrub_wrap     (scrub_wrap[1:0]),
      .read_single    (bank_single),
      .read_double    (bank_read_double),
      .error_address_0(plan_error_address_0),
      .error_address_1(plan_error_address_1)
  );

  // Coefficient memory
  bmcd_csr_coef_ram coef (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_busy    (coef_sweep),
      .coef_req      (coef_req),
      .coef_branch   (coef_branch),
      .coef_row      (coef_row),
      .coef_error    (coef_error),
      .apb_req       (table_req[TABLE_COEF]),
      .apb_write     (write_reg),
      .apb_index     (word_reg[8:0]),
      .apb_wdata     (wdata_reg[15:0]),
      .apb_flip      (ecc_inject),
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
      .apb_req      (table_req[TABLE_TERM]),
      .apb_write    (write_reg),
      .apb_address  (word_reg[11:0]),
      .apb_wdata    (wdata_reg[15:0]),
      .apb_flip     (ecc_inject),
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
      .read_address (term_read_address)
  );

  // Slot phase table
  bmcd_csr_phase phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_busy (phase_sweep),
      .phase_req  (phase_req),
      .phase_slot (phase_slot),
      .phase_word (phase_word),
      .apb_req    (table_req[TABLE_PHASE]),
      .apb_write  (write_reg),
      .apb_address(word_reg[5:0]),
      .apb_wdata  (wdata_reg[15:0]),
      .apb_done   (phase_done),
      .apb_rdata  (phase_rdata)
  );

  // Scrubber pacing
  assign scrub_tick = (scrub_period != 16'd0) & (scrub_count_reg == 16'd0) & ~sweep_busy;
  assign bank_scrub_tick = {
    scrub_tick & (scrub_target_reg == 2'd1), scrub_tick & (scrub_target_reg == 2'd0)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_count_reg  <= 16'd0;
      scrub_target_reg <= 2'd0;
    end else begin
      scrub_count_reg <= (scrub_count_reg == 16'd0) ? scrub_period - 1'b1 : scrub_count_reg - 1'b1;
      if (scrub_wrap[scrub_target_reg]) begin
        scrub_target_reg <= scrub_target_reg + 1'b1;
      end
    end
  end

  // Control registers
  bmcd_csr_settings settings (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_write               (reg_write),
      .word_reg                (word_reg),
      .wdata_reg               (wdata_reg),
      .plan_slot_enable        (plan_slot_enable),
      .plan_slot_enable_early  (plan_slot_enable_early),
      .cfg_n_ts                (cfg_n_ts),
      .cfg_l_ts                (cfg_l_ts),
      .commit_request          (commit_request),
      .ecc_inject              (ecc_inject),
      .upset_data              (upset_data),
      .upset_check             (upset_check),
      .upset_entry             (upset_entry),
      .scrub_period            (scrub_period),
      .force_on                (force_on),
      .force_off               (force_off),
      .slot_enable             (slot_enable),
      .slot_idle               (slot_idle),
      .cfg_dc_enable           (cfg_dc_enable),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_gain                (cfg_gain),
      .cfg_sat_threshold       (cfg_sat_threshold),
      .cfg_power_window        (cfg_power_window),
      .cfg_power_restart       (cfg_power_restart),
      .stat_clear_in_saturated (stat_clear_in_saturated),
      .stat_clear_out_saturated(stat_clear_out_saturated),
      .stat_clear_beam_gaps    (stat_clear_beam_gaps),
      .cfg_half_window         (cfg_half_window),
      .cfg_llr_scale           (cfg_llr_scale),
      .cfg_esn0_threshold      (cfg_esn0_threshold),
      .cfg_soft_sat_threshold  (cfg_soft_sat_threshold),
      .cfg_signal_level        (cfg_signal_level),
      .cfg_uw_threshold        (cfg_uw_threshold),
      .cfg_period_frames       (cfg_period_frames)
  );

  // Interrupts, event counters and error capture
  bmcd_csr_events events (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_write            (reg_write),
      .word_reg             (word_reg),
      .wdata_reg            (wdata_reg[17:0]),
      .event_missing        (event_missing),
      .event_early          (event_early),
      .event_late           (event_late),
      .event_commit_done    (event_commit_done),
      .event_commit_rejected(event_commit_rejected),
      .event_descriptor     (event_descriptor),
      .event_erasure        (event_erasure),
      .plan_single          (bank_single),
      .plan_double          (bank_read_double),
      .plan_address_0       (plan_error_address_0),
      .plan_address_1       (plan_error_address_1),
      .coef_single          (coef_single),
      .coef_double          (coef_read_double),
      .term_single          (term_single),
      .term_double          (term_read_double),
      .term_address         (term_read_address),
      .sweep_busy           (sweep_busy),
      .report_drop_event    (stat_rpt_drop_event),
      .record_drop_event    (stat_soft_drop_event),
      .irq                  (irq),
      .int_status           (int_status),
      .int_enable           (int_enable),
      .counters             (counters),
      .plan_error_address   (plan_error_address),
      .term_error_address   (term_error_address),
      .unit_clear           (unit_clear)
  );

  assign stat_clear_demod_bursts = unit_clear[0];
  assign stat_clear_demod_erased = unit_clear[1];
  assign stat_clear_demod_missed = unit_clear[2];
  assign stat_clear_soft_records = unit_clear[3];
  assign stat_clear_soft_overflow = unit_clear[4];
  assign stat_clear_soft_no_signal = unit_clear[5];
  assign stat_clear_soft_saturation = unit_clear[6];
  assign stat_clear_soft_plan_error = unit_clear[7];
  assign stat_clear_soft_relock = unit_clear[8];
  assign stat_clear_soft_dropped = unit_clear[9];
  assign stat_clear_tmon_measured = unit_clear[10];
  assign stat_clear_tmon_no_monitor = unit_clear[11];
  assign stat_clear_tmon_no_signal = unit_clear[12];
  assign stat_clear_tmon_outside = unit_clear[13];
  assign stat_clear_tmon_lost = unit_clear[14];
  assign stat_clear_rpt_dropped = unit_clear[15];
  assign stat_clear_rpt_late = unit_clear[16];
  assign stat_clear_rpt_lost = unit_clear[17];

  // Protection, byte offset and the unused terminal read port
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{PPROT, term_aux_grant, term_aux_data, term_aux_double, term_upset_done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
