// Rotation onto the decided point

module bmcd_decision_rotate (
    input  wire signed [15:0] x,
    input  wire signed [15:0] y,
    input  wire        [ 2:0] decision,
    input  wire               eight,
    output wire signed [15:0] in_phase,
    output wire signed [15:0] quadrature
);

  // Turn back by whole quarters
  wire [1:0] quarter = eight ? decision[2:1] : decision[1:0];
  wire odd_eighth = eight & decision[0];
  reg signed [15:0] rotated_x;
  reg signed [15:0] rotated_y;

  always @(*) begin
    case (quarter)
      2'd0: begin
        rotated_x = x;
        rotated_y = y;
      end
      2'd1: begin
        rotated_x = y;
        rotated_y = -x;
      end
      2'd2: begin
        rotated_x = -x;
        rotated_y = -y;
      end
      default: begin
        rotated_x = -y;
        rotated_y = x;
      end
    endcase
  end

  // Turn back the odd eighth, 181/256 for the square root of one half
  wire signed [16:0] eighth_sum = {rotated_x[15], rotated_x} + {rotated_y[15], rotated_y};
  wire signed [16:0] eighth_difference = {rotated_y[15], rotated_y} - {rotated_x[15], rotated_x};
  wire signed [25:0] eighth_u = eighth_sum * 26'sd181;
  wire signed [25:0] eighth_v = eighth_difference * 26'sd181;

  assign in_phase   = odd_eighth ? eighth_u[23:8] : rotated_x;
  assign quadrature = odd_eighth ? eighth_v[23:8] : rotated_y;

  // Rounding drops the low bits and the products never reach the top two
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_eighth = ^{eighth_u[25:24], eighth_u[7:0], eighth_v[25:24], eighth_v[7:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
