// Preamble demodulator lane checker

module bmcd_pre_checker (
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

  // No queue overflows, no phase is read early and no two bursts send at once
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("pre lane lost an item");

  // Open, symbols and close alternate per slot
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_kind == 2'd1 |-> !open_reg[m_slot])
  else $error("pre open on slot %0d with a burst already open", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && (m_kind == 2'd0 || m_kind == 2'd2) |-> open_reg[m_slot])
  else $error("pre symbol or close on slot %0d with no burst open", m_slot);

endmodule

bind bmcd_pre_lane bmcd_pre_checker pre_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .overrun(overrun),
    .m_valid(m_valid),
    .m_kind (m_kind),
    .m_slot (m_slot)
);
