// Plan bank swap proof

module bmcd_plan_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_strobe,
    input logic [ 5:0] cfg_n_ts,
    input logic [ 9:0] cfg_l_ts,
    input logic        commit_request,
    input logic [31:0] issue_data,
    input logic        issue_error,
    input logic        check_grant,
    input logic [31:0] check_data,
    input logic        check_error
);

  logic shadow_bank;
  logic issue_bank;

  /* verilator lint_off PINCONNECTEMPTY */
  bmcd_plan dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_strobe         (frame_strobe),
      .tick_last            (),
      .tick_tag             (),
      .desc_valid           (),
      .desc                 (),
      .frame_relock         (),
      .frame_start          (),
      .frame_number         (),
      .unit_start           (),
      .frame_lengths        (),
      .plan_slot_enable     (),
      .cfg_n_ts             (cfg_n_ts),
      .cfg_l_ts             (cfg_l_ts),
      .commit_request       (commit_request),
      .shadow_bank          (shadow_bank),
      .issue_bank           (issue_bank),
      .issue_req            (),
      .issue_address        (),
      .issue_data           (issue_data),
      .issue_error          (issue_error),
      .check_req            (),
      .check_address        (),
      .check_grant          (check_grant),
      .check_data           (check_data),
      .check_error          (check_error),
      .status_pending       (),
      .status_passed        (),
      .status_locked        (),
      .status_taken         (),
      .status_erasing       (),
      .status_time_locked   (),
      .status_missed        (),
      .status_frame         (),
      .status_ts            (),
      .status_n_ts          (),
      .status_l_ts          (),
      .status_reject_cause  (),
      .status_reject_entry  (),
      .event_missing        (),
      .event_early          (),
      .event_late           (),
      .event_commit_done    (),
      .event_commit_rejected(),
      .event_descriptor     (),
      .event_erasure        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  wire  frame_begin = dut.frame_begin;
  wire  cutoff = dut.cutoff;
  wire  taken = dut.taken_reg;
  wire  pending = dut.pending_reg;
  wire  passed = dut.passed_reg;
  wire  check_busy = dut.check_busy;

  // Previous cycle
  logic past_valid_reg;
  logic past_shadow_reg;
  logic past_issue_reg;
  logic past_frame_begin_reg;
  logic past_cutoff_reg;

  always_ff @(posedge clk) begin
    past_valid_reg       <= rst_n;
    past_shadow_reg      <= shadow_bank;
    past_issue_reg       <= issue_bank;
    past_frame_begin_reg <= frame_begin;
    past_cutoff_reg      <= cutoff;
  end

  // Banks swap only at their events
  always_ff @(posedge clk) begin
    if (rst_n && past_valid_reg) begin
      assert (shadow_bank == past_shadow_reg || past_frame_begin_reg);
      assert (issue_bank == past_issue_reg || past_cutoff_reg);
    end
  end

  // Every take is followed by exactly one swap at the next frame start
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert ((shadow_bank == issue_bank) == taken);
    end
  end

  // Commit handshake invariants
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (!(taken && pending));
      assert (!check_busy || (pending && !passed && !taken));
      assert (!passed || pending);
    end
  end

endmodule
