// Demodulator lane checker

module bmcd_vv_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       overrun,
    input logic       m_valid,
    input logic [1:0] m_kind,
    input logic [5:0] m_slot
);

  logic [63:0] open_reg;

  // Track which slots have a burst open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else if (m_valid && m_kind == 2'd1) begin
      open_reg[m_slot] <= 1'b1;
    end else if (m_valid && m_kind == 2'd2) begin
      open_reg[m_slot] <= 1'b0;
    end
  end

  // No queue inside the lane overflows
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("vv lane queue overflow");

  // Open, symbols and close alternate per slot
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_kind == 2'd1 |-> !open_reg[m_slot])
  else $error("vv open on slot %0d with a burst already open", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && (m_kind == 2'd0 || m_kind == 2'd2) |-> open_reg[m_slot])
  else $error("vv symbol or close on slot %0d with no burst open", m_slot);

endmodule

bind bmcd_vv_lane bmcd_vv_checker vv_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .overrun(overrun),
    .m_valid(m_valid),
    .m_kind (m_kind),
    .m_slot (m_slot)
);
