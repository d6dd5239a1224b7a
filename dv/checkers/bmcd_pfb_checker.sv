// Polyphase filter bank checker

module bmcd_pfb_checker #(
    parameter int LATENCY = 3,
    parameter int MARGIN  = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic        s_tick_last,
    input logic        tick_accept,
    input logic        tick_bank,
    input logic        coef_req,
    input logic [ 4:0] coef_branch,
    input logic [ 4:0] issue_step,
    input logic        read_valid,
    input logic        read_bank,
    input logic        m_valid,
    input logic        m_first,
    input logic [35:0] m_data_a,
    input logic [35:0] m_data_b,
    input logic [25:0] m_tag,
    input logic        m_saturated,
    input logic        m_coef_error
);

  logic [4:0] output_remaining;
  logic [31:0] rows_requested;
  logic [31:0] sample_count;
  logic [31:0] accept_count[2];
  int since_reset;

  // Count cycles since reset, up to the deepest $past below
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < LATENCY) since_reset <= since_reset + 1;
  end

  // Count the cycles left in the current output tick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_remaining <= '0;
    end else if (m_valid && m_first) begin
      output_remaining <= 5'd31;
    end else if (m_valid && output_remaining != 0) begin
      output_remaining <= output_remaining - 1'b1;
    end
  end

  // Track the rows requested for the current tick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_requested <= '0;
    end else if (coef_req) begin
      rows_requested <= (issue_step == 0 ? 32'd0 : rows_requested) | (32'd1 << coef_branch);
    end
  end

  // Count samples since each tick point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
      accept_count <= '{default: '0};
    end else begin
      if (s_valid) begin
        sample_count <= sample_count + 1'b1;
      end
      if (tick_accept) begin
        accept_count[tick_bank] <= sample_count + 1'b1;
      end
    end
  end

  // Output ticks are 32 consecutive cycles with constant tag and marks
  output_cycles_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_remaining != 0 |-> m_valid && !m_first)
  else $error("pfb: output tick cut short or restarted");

  output_starts_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) output_remaining == 0 && m_valid |-> m_first)
  else $error("pfb: output cycle outside a tick");

  output_marks_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && m_valid && !m_first |-> m_tag == $past(
      m_tag
  ) && m_saturated == $past(
      m_saturated
  ) && m_coef_error == $past(
      m_coef_error
  ))
  else $error("pfb: tag or marks changed inside a tick");

  // Every row request returns into the read stage
  row_returns_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY |-> read_valid == $past(
      coef_req, LATENCY
  ))
  else $error("pfb: returned row not aligned with its request");

  rows_requested_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_req && issue_step != 0 |-> !rows_requested[coef_branch])
  else $error("pfb: row requested twice in one tick");

  rows_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_req && issue_step == 5'd31 |-> (rows_requested | (32'd1 << coef_branch)) == '1)
  else $error("pfb: tick ended without all 32 rows");

  // Ticks are never dropped and the buffer keeps every tap until read
  tick_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_tick_last |-> tick_accept)
  else $error("pfb: tick point within 32 samples of the previous one was dropped");

  taps_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> sample_count - accept_count[read_bank] <= MARGIN)
  else $error("pfb: sample buffer overwritten while a tick still reads it");

  // No unknowns on valid outputs
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_first, m_data_a, m_data_b, m_tag, m_saturated, m_coef_error}
  ))
  else $error("pfb: unknown value on a valid output");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, coef_req}
  ) && (!coef_req || !$isunknown(
      coef_branch
  )))
  else $error("pfb: unknown output control");

endmodule

bind bmcd_pfb bmcd_pfb_checker #(
    .LATENCY(BMCD_COEF_LATENCY),
    .MARGIN ((BMCD_BRANCH_TAPS + 1) * BMCD_BRANCHES - BMCD_PROTO_TAPS)
) pfb_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_tick_last (s_tick_last),
    .tick_accept (tick_accept),
    .tick_bank   (tick_bank),
    .coef_req    (coef_req),
    .coef_branch (coef_branch),
    .issue_step  (stage_step_reg[0]),
    .read_valid  (read_valid),
    .read_bank   (read_bank),
    .m_valid     (m_valid),
    .m_first     (m_first),
    .m_data_a    (m_data_a),
    .m_data_b    (m_data_b),
    .m_tag       (m_tag),
    .m_saturated (m_saturated),
    .m_coef_error(m_coef_error)
);
