// Es/N0 code from burst sums

module bmcd_esn0_code #(
    parameter integer SIDE_W = 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    input  wire signed [      23:0] s_signal_sum,
    input  wire        [      37:0] s_error_sum,
    input  wire        [       8:0] s_count,
    input  wire        [SIDE_W-1:0] s_side,
    output reg                      m_valid,
    output reg         [       7:0] m_esn0,
    output reg         [SIDE_W-1:0] m_side
);

  localparam integer SU_W = 24;
  localparam integer SV_W = 38;

  // Logarithm in 1/32 octave
  function [9:0] log_code;
    input [SV_W-1:0] value;
    integer bit_number;
    integer position;
    // Only the fraction below the leading one is kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SV_W+4:0] normal;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [4:0] fraction;
    reg [4:0] table_value;
    begin
      position = 0;
      for (bit_number = 0; bit_number < SV_W; bit_number = bit_number + 1) begin
        if (value[bit_number]) begin
          position = bit_number;
        end
      end
      normal   = {value, 5'd0} >> position;
      fraction = normal[4:0];
      case (fraction)
        5'd0: table_value = 5'd0;
        5'd1: table_value = 5'd1;
        5'd2: table_value = 5'd3;
        5'd3: table_value = 5'd4;
        5'd4: table_value = 5'd5;
        5'd5: table_value = 5'd7;
        5'd6: table_value = 5'd8;
        5'd7: table_value = 5'd9;
        5'd8: table_value = 5'd10;
        5'd9: table_value = 5'd11;
        5'd10: table_value = 5'd13;
        5'd11: table_value = 5'd14;
        5'd12: table_value = 5'd15;
        5'd13: table_value = 5'd16;
        5'd14: table_value = 5'd17;
        5'd15: table_value = 5'd18;
        5'd16: table_value = 5'd19;
        5'd17: table_value = 5'd20;
        5'd18: table_value = 5'd21;
        5'd19, 5'd20: table_value = 5'd22;
        5'd21: table_value = 5'd23;
        5'd22: table_value = 5'd24;
        5'd23: table_value = 5'd25;
        5'd24: table_value = 5'd26;
        5'd25, 5'd26: table_value = 5'd27;
        5'd27: table_value = 5'd28;
        5'd28: table_value = 5'd29;
        5'd29: table_value = 5'd30;
        default: table_value = 5'd31;
      endcase
      log_code = {position[4:0], 5'd0} + {5'd0, table_value};
    end
  endfunction

  // Stage 1, logarithms
  reg              valid1_reg;
  reg [SIDE_W-1:0] side1_reg;
  reg [       9:0] log_signal1_reg;
  reg [       9:0] log_error1_reg;
  reg [       9:0] log_count1_reg;
  reg              no_signal1_reg;
  reg              no_noise1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      side1_reg       <= s_side;
      log_signal1_reg <= log_code({{(SV_W - SU_W) {1'b0}}, s_signal_sum});
      log_error1_reg  <= log_code(s_error_sum);
      log_count1_reg  <= log_code({{(SV_W - 9) {1'b0}}, s_count});
      no_signal1_reg  <= (s_signal_sum <= 0);
      no_noise1_reg   <= (s_error_sum == {SV_W{1'b0}});
    end
  end

  // Stage 2, log ratio
  wire signed [12:0] ratio = $signed(
      {2'b00, log_signal1_reg, 1'b0}
  ) - $signed(
      {3'b000, log_count1_reg}
  ) - $signed(
      {3'b000, log_error1_reg}
  ) - 13'sd32;

  reg valid2_reg;
  reg [SIDE_W-1:0] side2_reg;
  reg signed [12:0] ratio2_reg;
  reg no_signal2_reg;
  reg no_noise2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      side2_reg      <= side1_reg;
      ratio2_reg     <= ratio;
      no_signal2_reg <= no_signal1_reg;
      no_noise2_reg  <= no_noise1_reg;
    end
  end

  // Stage 3, quarter-decibel code
  wire signed [22:0] scaled = ratio2_reg * 23'sd771;
  wire signed [22:0] code_wide = (scaled >>> 11) + 23'sd40;
  reg [7:0] code;

  always @(*) begin
    if (no_signal2_reg) begin
      code = 8'd0;
    end else if (no_noise2_reg) begin
      code = 8'd255;
    end else if (code_wide < 0) begin
      code = 8'd0;
    end else if (code_wide > 23'sd255) begin
      code = 8'd255;
    end else begin
      code = code_wide[7:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      m_side <= side2_reg;
      m_esn0 <= code;
    end
  end

endmodule
