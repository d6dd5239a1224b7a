// APB4 slave checks

module bmcd_csr_checker #(
    parameter int WAIT_LIMIT = 6000
) (
    input logic        clk,
    input logic        rst_n,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [15:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic        PREADY,
    input logic [31:0] PRDATA,
    input logic        PSLVERR
);

  int wait_reg;
  bit in_reset_reg = 1'b0;

  // Count wait states of the current transfer
  always_ff @(posedge clk) begin
    if (!rst_n || !(PSEL && PENABLE) || PREADY) wait_reg <= 0;
    else wait_reg <= wait_reg + 1;
  end

  // Master side
  assert property (@(posedge clk) disable iff (!rst_n) (PSEL && !PENABLE) |=> (PSEL && PENABLE))
  else $error("setup phase not followed by access phase");

  assert property (@(posedge clk) disable iff (!rst_n) (PSEL && PENABLE && !PREADY) |=>
      (PSEL && PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  )))
  else $error("transfer changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) (PSEL && !PENABLE) |=> ($stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  )))
  else $error("transfer changed between setup and access");

  // Slave side
  assert property (@(posedge clk) disable iff (!rst_n) PREADY |-> (PSEL && PENABLE))
  else $error("PREADY outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |-> PREADY)
  else $error("PSLVERR without PREADY");

  assert property (@(posedge clk) disable iff (!rst_n) (PREADY && !PWRITE) |-> !$isunknown(PRDATA))
  else $error("unknown read data");

  assert property (@(posedge clk) disable iff (!rst_n) wait_reg < WAIT_LIMIT)
  else $error("transfer waited %0d cycles", wait_reg);

  // Track the cycles already spent in reset
  always @(posedge clk) in_reset_reg <= !rst_n;

  // PREADY has a synchronous reset, so it is checked from the second reset cycle on
  assert property (@(posedge clk) (!rst_n && in_reset_reg) |-> !PREADY)
  else $error("PREADY during reset");

endmodule
