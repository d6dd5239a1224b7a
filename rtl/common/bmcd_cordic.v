// Vectoring CORDIC

module bmcd_cordic #(
    parameter integer IN_W   = 16,
    parameter integer SIDE_W = 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    input  wire signed [  IN_W-1:0] s_x,
    input  wire signed [  IN_W-1:0] s_y,
    input  wire        [SIDE_W-1:0] s_side,
    output wire                     m_valid,
    output wire        [      15:0] m_angle,
    output wire        [    IN_W:0] m_magnitude,
    output wire        [SIDE_W-1:0] m_side
);

  localparam integer ITERATIONS = 14;
  localparam integer WORK_W = IN_W + 2;
  localparam integer STAGES = ITERATIONS + 1;

  // Angle steps in units of 2^-16 turn
  function [15:0] step_angle;
    input integer iteration;
    begin
      case (iteration)
        0: step_angle = 16'd8192;
        1: step_angle = 16'd4836;
        2: step_angle = 16'd2555;
        3: step_angle = 16'd1297;
        4: step_angle = 16'd651;
        5: step_angle = 16'd326;
        6: step_angle = 16'd163;
        7: step_angle = 16'd81;
        8: step_angle = 16'd41;
        9: step_angle = 16'd20;
        10: step_angle = 16'd10;
        11: step_angle = 16'd5;
        12: step_angle = 16'd3;
        default: step_angle = 16'd1;
      endcase
    end
  endfunction

  reg                      valid_reg                        [0:STAGES-1];
  reg signed  [WORK_W-1:0] x_reg                            [0:STAGES-1];
  reg signed  [WORK_W-1:0] y_reg                            [0:STAGES-1];
  reg         [      15:0] z_reg                            [0:STAGES-1];
  reg         [SIDE_W-1:0] side_reg                         [0:STAGES-1];

  wire signed [WORK_W-1:0] x_wide = {{2{s_x[IN_W-1]}}, s_x};
  wire signed [WORK_W-1:0] y_wide = {{2{s_y[IN_W-1]}}, s_y};

  // Turn the left half-plane over
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      x_reg[0]    <= s_x[IN_W-1] ? -x_wide : x_wide;
      y_reg[0]    <= s_x[IN_W-1] ? -y_wide : y_wide;
      z_reg[0]    <= s_x[IN_W-1] ? 16'd32768 : 16'd0;
      side_reg[0] <= s_side;
    end
  end

  // Rotate towards the x axis
  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer SHIFT = stage - 1;
      wire signed [WORK_W-1:0] x_shifted = x_reg[stage-1] >>> SHIFT;
      wire signed [WORK_W-1:0] y_shifted = y_reg[stage-1] >>> SHIFT;
      wire                     positive = ~y_reg[stage-1][WORK_W-1];

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[stage] <= 1'b0;
        end else begin
          valid_reg[stage] <= valid_reg[stage-1];
        end
      end

      always @(posedge clk) begin
        if (valid_reg[stage-1]) begin
          if (positive) begin
            x_reg[stage] <= x_reg[stage-1] + y_shifted;
            y_reg[stage] <= y_reg[stage-1] - x_shifted;
            z_reg[stage] <= z_reg[stage-1] + step_angle(SHIFT);
          end else begin
            x_reg[stage] <= x_reg[stage-1] - y_shifted;
            y_reg[stage] <= y_reg[stage-1] + x_shifted;
            z_reg[stage] <= z_reg[stage-1] - step_angle(SHIFT);
          end
          side_reg[stage] <= side_reg[stage-1];
        end
      end
    end
  endgenerate

  assign m_valid = valid_reg[STAGES-1];
  assign m_angle = z_reg[STAGES-1];
  assign m_magnitude = x_reg[STAGES-1][IN_W:0];
  assign m_side = side_reg[STAGES-1];

  // Top bit of the magnitude is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sign = x_reg[STAGES-1][WORK_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
