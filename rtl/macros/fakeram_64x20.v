// fakeram_64x20 simulation model

module fakeram_64x20 (
    output wire [19:0] rd_out,
    input  wire [ 5:0] addr_in,
    input  wire        we_in,
    input  wire [19:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  bmcd_fakeram_model #(
      .DEPTH (64),
      .WIDTH (20),
      .ADDR_W(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
