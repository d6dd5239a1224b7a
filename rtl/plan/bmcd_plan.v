// Burst plan control

module bmcd_plan #(
    parameter integer BUILD_A = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frame_strobe,
    output wire        tick_last,
    output wire [25:0] tick_tag,
    output wire        desc_valid,
    output wire [67:0] desc,
    output wire        frame_relock,
    output wire        frame_start,
    output wire [ 7:0] frame_number,
    output wire        unit_start,
    output wire [71:0] frame_lengths,
    output wire [63:0] plan_slot_enable,
    output wire [63:0] plan_slot_enable_early,
    input  wire [ 5:0] cfg_n_ts,
    input  wire [ 9:0] cfg_l_ts,
    input  wire        commit_request,
    output reg         shadow_bank,
    output reg         issue_bank,
    output wire        issue_req,
    output wire [10:0] issue_address,
    input  wire [31:0] issue_data,
    input  wire        issue_error,
    output wire        check_req,
    output wire [10:0] check_address,
    input  wire        check_grant,
    input  wire [31:0] check_data,
    input  wire        check_error,
    output wire        status_pending,
    output wire        status_passed,
    output wire        status_locked,
    output wire        status_taken,
    output wire        status_erasing,
    output wire        status_time_locked,
    output wire        status_missed,
    output wire [ 7:0] status_frame,
    output wire [ 4:0] status_ts,
    output wire [ 5:0] status_n_ts,
    output wire [ 9:0] status_l_ts,
    output reg  [ 4:0] status_reject_cause,
    output reg  [10:0] status_reject_entry,
    output wire        event_missing,
    output wire        event_early,
    output wire        event_late,
    output reg         event_commit_done,
    output reg         event_commit_rejected,
    output wire        event_descriptor,
    output wire        event_erasure
);

  `include "bmcd_defs.vh"

  localparam integer ISSUE_OFFSET = BMCD_ISSUE_OFFSET;
  localparam integer READ_LATENCY = 3;

  reg         pending_reg;
  reg         passed_reg;
  reg         taken_reg;
  reg  [ 5:0] new_n_ts_reg;
  reg  [ 9:0] new_l_ts_reg;

  wire [ 7:0] frame;
  wire [ 4:0] ts;
  wire [ 5:0] n_ts;
  wire [ 9:0] l_ts;
  wire [12:0] abs_unit;
  wire        time_locked;
  wire        missed;
  wire        frame_begin;
  wire        relock;
  wire        issue_point;
  wire        cutoff;
  wire [ 7:0] event_frame;
  wire [ 4:0] event_ts;
  wire [12:0] event_abs_unit;
  wire        run_active;
  wire        check_start;
  wire        check_busy;
  wire        check_done;
  wire        check_pass;
  wire [ 4:0] check_cause;
  wire [10:0] check_location;
  wire        take;
  wire        enable_write;
  wire [ 5:0] enable_slot;
  wire [ 1:0] enable_rate;
  wire [ 1:0] enable_type;
  wire [ 8:0] enable_length;
  wire [12:0] enable_start_unit;

  // Time base
  bmcd_plan_timebase #(
      .ISSUE_OFFSET(ISSUE_OFFSET)
  ) timebase (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_strobe         (frame_strobe),
      .settings_swap        (taken_reg),
      .swap_n_ts            (new_n_ts_reg),
      .swap_l_ts            (new_l_ts_reg),
      .early_settings       (pending_reg & passed_reg),
      .early_n_ts           (cfg_n_ts),
      .early_l_ts           (cfg_l_ts),
      .tick_last            (tick_last),
      .tick_tag             (tick_tag),
      .locked_reg           (time_locked),
      .missed_reg           (missed),
      .frame_reg            (frame),
      .ts_reg               (ts),
      .n_ts_reg             (n_ts),
      .l_ts_reg             (l_ts),
      .abs_unit_reg         (abs_unit),
      .event_frame_start_reg(frame_begin),
      .event_relock_reg     (relock),
      .event_missing_reg    (event_missing),
      .event_early_reg      (event_early),
      .event_late_reg       (event_late),
      .event_unit_start_reg (unit_start),
      .event_issue_reg      (issue_point),
      .event_cutoff_reg     (cutoff),
      .event_frame_reg      (event_frame),
      .event_ts_reg         (event_ts),
      .event_abs_unit_reg   (event_abs_unit),
      .frame_lengths        (frame_lengths)
  );

  // Descriptor issue
  bmcd_plan_issue #(
      .ISSUE_OFFSET(ISSUE_OFFSET),
      .READ_LATENCY(READ_LATENCY)
  ) issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_issue      (issue_point),
      .event_relock     (relock),
      .event_frame      (event_frame),
      .event_ts         (event_ts),
      .event_abs_unit   (event_abs_unit),
      .frame            (frame),
      .n_ts             (n_ts),
      .l_ts             (l_ts),
      .next_n_ts        (taken_reg ? new_n_ts_reg : n_ts),
      .next_l_ts        (taken_reg ? new_l_ts_reg : l_ts),
      .issue_req        (issue_req),
      .issue_address    (issue_address),
      .issue_data       (issue_data),
      .issue_error      (issue_error),
      .desc_valid       (desc_valid),
      .desc             (desc),
      .frame_relock     (frame_relock),
      .run_active       (run_active),
      .enable_write     (enable_write),
      .enable_slot      (enable_slot),
      .enable_rate      (enable_rate),
      .enable_type      (enable_type),
      .enable_length    (enable_length),
      .enable_start_unit(enable_start_unit),
      .event_descriptor (event_descriptor),
      .event_erasure    (event_erasure)
  );

  // Slot enables
  bmcd_plan_enable #(
      .BUILD_A(BUILD_A)
  ) enable (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (relock),
      .event_unit_start      (unit_start),
      .event_abs_unit        (event_abs_unit),
      .enable_write          (enable_write),
      .enable_slot           (enable_slot),
      .enable_rate           (enable_rate),
      .enable_type           (enable_type),
      .enable_length         (enable_length),
      .enable_start_unit     (enable_start_unit),
      .plan_slot_enable      (plan_slot_enable),
      .plan_slot_enable_early(plan_slot_enable_early)
  );

  // Commit checker
  bmcd_plan_check #(
      .BUILD_A     (BUILD_A),
      .READ_LATENCY(READ_LATENCY)
  ) check (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (check_start),
      .take         (take),
      .n_ts         (cfg_n_ts),
      .l_ts         (cfg_l_ts),
      .check_req    (check_req),
      .check_address(check_address),
      .check_grant  (check_grant),
      .check_data   (check_data),
      .check_error  (check_error),
      .busy         (check_busy),
      .done         (check_done),
      .pass         (check_pass),
      .cause        (check_cause),
      .location     (check_location)
  );

  assign check_start = commit_request & ~pending_reg & ~taken_reg & ~check_busy;
  assign take = cutoff & pending_reg & passed_reg & ~run_active;

  // Commit, cutoff and swap
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      passed_reg <= 1'b0;
      taken_reg <= 1'b0;
      issue_bank <= 1'b0;
      shadow_bank <= 1'b1;
      new_n_ts_reg <= 6'd0;
      new_l_ts_reg <= 10'd0;
      status_reject_cause <= 5'd0;
      status_reject_entry <= 11'd0;
      event_commit_done <= 1'b0;
      event_commit_rejected <= 1'b0;
    end else begin
      event_commit_done <= frame_begin & taken_reg;
      event_commit_rejected <= check_done & ~check_pass;
      if (check_start) begin
        pending_reg <= 1'b1;
        passed_reg  <= 1'b0;
      end else if (take) begin
        pending_reg <= 1'b0;
        passed_reg  <= 1'b0;
      end else if (check_done) begin
        pending_reg <= check_pass;
        passed_reg  <= check_pass;
      end
      if (check_done & ~check_pass) begin
        status_reject_cause <= check_cause;
        status_reject_entry <= check_location;
      end
      if (take) begin
        taken_reg <= 1'b1;
        issue_bank <= ~issue_bank;
        new_n_ts_reg <= cfg_n_ts;
        new_l_ts_reg <= cfg_l_ts;
      end else if (frame_begin & taken_reg) begin
        taken_reg   <= 1'b0;
        shadow_bank <= ~shadow_bank;
      end
    end
  end

  // Frame start for the report unit
  assign frame_start = frame_begin;
  assign frame_number = event_frame;

  // Status
  // The commit shows as pending and locked in the cycle of commit_request,
  // because an APB transfer can start in that cycle and must already be refused.
  assign status_pending = pending_reg | check_start;
  assign status_passed = passed_reg;
  assign status_locked = pending_reg | taken_reg | check_start;
  assign status_taken = taken_reg;
  assign status_erasing = run_active;
  assign status_time_locked = time_locked;
  assign status_missed = missed;
  assign status_frame = frame;
  assign status_ts = ts;
  assign status_n_ts = n_ts;
  assign status_l_ts = l_ts;

  // Unused time-base outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_time = ^abs_unit;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
