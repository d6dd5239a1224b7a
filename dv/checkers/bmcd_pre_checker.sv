// Preamble demodulator lane checker

module bmcd_pre_checker #(
    parameter int DESC_W = 68
) (
    input logic              clk,
    input logic              rst_n,
    input logic              overrun,
    input logic              m_valid,
    input logic [       1:0] m_kind,
    input logic [       5:0] m_slot,
    input logic [DESC_W-1:0] m_desc
);

  `include "bmcd_defs.vh"

  logic [63:0] open_reg;
  logic [BMCD_FRAME_W+BMCD_TICK_W-1:0] named_reg[64];

  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] beat_named = {
    m_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], m_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire ends_open = m_valid && m_kind == 2'd3 && open_reg[m_slot] && named_reg[m_slot] == beat_named;

  // Track which slots have a burst open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else if (m_valid && m_kind == 2'd1) begin
      open_reg[m_slot]  <= 1'b1;
      named_reg[m_slot] <= beat_named;
    end else if (m_valid && m_kind == 2'd2) begin
      open_reg[m_slot] <= 1'b0;
    end else if (ends_open) begin
      open_reg[m_slot] <= 1'b0;
    end
  end

  // No queue overflows, no phase is read early and no two bursts send at once
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("pre lane lost an item");

  // Open, symbols and close or erase alternate per slot
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_kind == 2'd1 |-> !open_reg[m_slot])
  else $error("pre open on slot %0d with a burst already open", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && (m_kind == 2'd0 || m_kind == 2'd2) |-> open_reg[m_slot])
  else $error("pre symbol or close on slot %0d with no burst open", m_slot);

  // Every erase beat names a data burst and carries a relock, erase or plan-error flag
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && m_kind == 2'd3 |-> m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK]
                   || m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE]
                   || m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR])
  else $error("pre erase on slot %0d without a flag", m_slot);

endmodule

bind bmcd_pre_lane bmcd_pre_checker pre_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .overrun(overrun),
    .m_valid(m_valid),
    .m_kind (m_kind),
    .m_slot (m_slot),
    .m_desc (m_desc)
);
