// Demodulator lane checker

module bmcd_vv_checker #(
    parameter int DESC_W = 68
) (
    input logic              clk,
    input logic              rst_n,
    input logic              overrun,
    input logic              crowded,
    input logic              m_valid,
    input logic [       1:0] m_kind,
    input logic [       5:0] m_slot,
    input logic [DESC_W-1:0] m_desc,
    input logic              back_in,
    input logic              back_out
);

  `include "bmcd_defs.vh"

  localparam int BACK_LATENCY = 27;

  logic [63:0] open_reg;
  logic [BMCD_FRAME_W+BMCD_TICK_W-1:0] open_tag_reg[64];

  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] beat_tag = {
    m_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], m_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire erase_flags = m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] | m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR];
  wire erase_of_open = m_valid && m_kind == 2'd3 && open_reg[m_slot] && beat_tag == open_tag_reg[m_slot];

  // Track which slots have a burst open, and its start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else if (m_valid && m_kind == 2'd1) begin
      open_reg[m_slot] <= 1'b1;
      open_tag_reg[m_slot] <= beat_tag;
    end else if ((m_valid && m_kind == 2'd2) || erase_of_open) begin
      open_reg[m_slot] <= 1'b0;
    end
  end

  // No queue inside the lane overflows
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("vv lane queue overflow");

  // At most two bursts of a slot wait for their first decision
  assert property (@(posedge clk) disable iff (!rst_n) !crowded)
  else $error("vv burst started behind two bursts still waiting for their first decision");

  // Open, symbols and close alternate per slot
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_kind == 2'd1 |-> !open_reg[m_slot])
  else $error("vv open on slot %0d with a burst already open", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && (m_kind == 2'd0 || m_kind == 2'd2) |-> open_reg[m_slot])
  else $error("vv symbol or close on slot %0d with no burst open", m_slot);

  // Erase beats name their own slot, and erasures leave open bursts alone
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && m_kind == 2'd3 |-> m_desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] == m_slot)
  else $error("vv erase beat on slot %0d names another slot", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n) erase_of_open |-> !erase_flags)
  else $error("vv erasure of slot %0d matches its open burst", m_slot);

  // An open burst ends early only through an abort or a cut, both marked relock
  assert property (@(posedge clk) disable iff (!rst_n)
                   erase_of_open |-> m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK])
  else $error("vv open burst of slot %0d erased without the relock flag", m_slot);

  // Erase tokens keep their place beside the decision pipeline
  int since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset <= BACK_LATENCY) since_reset <= since_reset + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) since_reset > BACK_LATENCY |-> back_out == $past(
      back_in, BACK_LATENCY
  ))
  else $error("vv back latency differs from the erase delay");

endmodule

bind bmcd_vv_lane bmcd_vv_checker vv_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .overrun (overrun),
    .crowded (crowded),
    .m_valid (m_valid),
    .m_kind  (m_kind),
    .m_slot  (m_slot),
    .m_desc  (m_desc),
    .back_in (token_valid),
    .back_out(result_valid)
);
