// Signed saturation

module bmcd_saturate #(
    parameter integer IN_W      = 20,
    parameter integer OUT_W     = 16,
    parameter integer SYMMETRIC = 0
) (
    input  wire signed [ IN_W-1:0] value_in,
    output wire signed [OUT_W-1:0] value_out,
    output wire                    saturated
);

  localparam integer WIDE_W = ((IN_W > OUT_W) ? IN_W : OUT_W) + 1;
  localparam signed [WIDE_W-1:0] LIMIT = {{(WIDE_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [WIDE_W-1:0] FLOOR = (SYMMETRIC != 0) ? -LIMIT : -LIMIT - 1;

  wire signed [WIDE_W-1:0] wide;
  wire                     over;
  wire                     under;

  // Compare at a width that holds both ranges
  assign wide = {{(WIDE_W - IN_W) {value_in[IN_W-1]}}, value_in};
  assign over = wide > LIMIT;
  assign under = wide < FLOOR;

  assign value_out = over ? LIMIT[OUT_W-1:0] : (under ? FLOOR[OUT_W-1:0] : wide[OUT_W-1:0]);
  assign saturated = over | under;

endmodule
