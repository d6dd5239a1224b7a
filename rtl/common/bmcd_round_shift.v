// Round half up and saturate

module bmcd_round_shift #(
    parameter integer IN_W      = 32,
    parameter integer SHIFT     = 10,
    parameter integer OUT_W     = 18,
    parameter integer SYMMETRIC = 0
) (
    input  wire signed [ IN_W-1:0] value_in,
    output wire signed [OUT_W-1:0] value_out,
    output wire                    saturated
);

  localparam integer SUM_W = IN_W + 1;
  localparam integer SHIFTED_W = SUM_W - SHIFT;

  wire signed [    SUM_W-1:0] sum;
  wire signed [SHIFTED_W-1:0] shifted;

  // Add half an output step
  generate
    if (SHIFT > 0) begin : g_round
      localparam signed [SUM_W-1:0] HALF = 1 <<< (SHIFT - 1);
      assign sum = {value_in[IN_W-1], value_in} + HALF;
    end else begin : g_exact
      assign sum = {value_in[IN_W-1], value_in};
    end
  endgenerate

  // Drop the fraction
  assign shifted = sum[SUM_W-1:SHIFT];

  bmcd_saturate #(
      .IN_W     (SHIFTED_W),
      .OUT_W    (OUT_W),
      .SYMMETRIC(SYMMETRIC)
  ) limit (
      .value_in (shifted),
      .value_out(value_out),
      .saturated(saturated)
  );

  // Sink the fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fraction = ^sum;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
