// fakeram_32x46 simulation model

module fakeram_32x46 (
    output wire [45:0] rd_out,
    input  wire [ 4:0] addr_in,
    input  wire        we_in,
    input  wire [45:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  bmcd_fakeram_model #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
