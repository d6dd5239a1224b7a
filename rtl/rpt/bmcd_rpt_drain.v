// Report averaging

module bmcd_rpt_drain #(
    parameter integer ENTRY_W = 83
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    input  wire [       11:0] s_terminal,
    input  wire [        7:0] s_frame,
    input  wire [ENTRY_W-1:0] s_entry,
    output reg                m_valid,
    output reg  [      127:0] m_record
);

  localparam [1:0] KIND_REPORT = 2'd1;

  // Reciprocal of the count, zero for none
  wire [16:0] reciprocal[0:255];
  genvar count_index;
  generate
    for (count_index = 0; count_index < 256; count_index = count_index + 1) begin : g_reciprocal
      if (count_index == 0) begin : g_none
        assign reciprocal[count_index] = 17'd0;
      end else begin : g_value
        localparam integer VALUE = (131072 + count_index) / (2 * count_index);
        assign reciprocal[count_index] = VALUE[16:0];
      end
    end
  endgenerate

  wire        [15:0] entry_first = s_entry[15:0];
  wire signed [23:0] entry_differences = s_entry[39:16];
  wire signed [23:0] entry_frequencies = s_entry[63:40];
  wire        [ 7:0] entry_count = s_entry[71:64];
  wire        [16:0] entry_reciprocal = reciprocal[entry_count];

  // Stage 1, partial products
  reg                valid_1_reg;
  reg         [11:0] terminal_1_reg;
  reg         [ 7:0] frame_1_reg;
  reg         [15:0] first_1_reg;
  reg         [ 7:0] count_1_reg;
  reg         [ 7:0] missed_1_reg;
  reg         [ 2:0] cause_1_reg;
  reg signed  [33:0] difference_high_reg;
  reg signed  [33:0] difference_low_reg;
  reg signed  [33:0] frequency_high_reg;
  reg signed  [33:0] frequency_low_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      terminal_1_reg      <= s_terminal;
      frame_1_reg         <= s_frame;
      first_1_reg         <= entry_first;
      count_1_reg         <= entry_count;
      missed_1_reg        <= s_entry[79:72];
      cause_1_reg         <= s_entry[82:80];
      difference_high_reg <= entry_differences * $signed({1'b0, entry_reciprocal[16:8]});
      difference_low_reg  <= entry_differences * $signed({1'b0, entry_reciprocal[7:0]});
      frequency_high_reg  <= entry_frequencies * $signed({1'b0, entry_reciprocal[16:8]});
      frequency_low_reg   <= entry_frequencies * $signed({1'b0, entry_reciprocal[7:0]});
    end
  end

  // Stage 2, products with the rounding constant
  reg               valid_2_reg;
  reg        [11:0] terminal_2_reg;
  reg        [ 7:0] frame_2_reg;
  reg        [15:0] first_2_reg;
  reg        [ 7:0] count_2_reg;
  reg        [ 7:0] missed_2_reg;
  reg        [ 2:0] cause_2_reg;
  reg signed [42:0] difference_reg;
  reg signed [42:0] frequency_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_2_reg <= 1'b0;
    end else begin
      valid_2_reg <= valid_1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_1_reg) begin
      terminal_2_reg <= terminal_1_reg;
      frame_2_reg <= frame_1_reg;
      first_2_reg <= first_1_reg;
      count_2_reg <= count_1_reg;
      missed_2_reg <= missed_1_reg;
      cause_2_reg <= cause_1_reg;
      difference_reg <= ({{9{difference_high_reg[33]}}, difference_high_reg} <<< 8) +
                        {{9{difference_low_reg[33]}}, difference_low_reg} + 43'sd32768;
      frequency_reg  <= ({{9{frequency_high_reg[33]}}, frequency_high_reg} <<< 8) +
                        {{9{frequency_low_reg[33]}}, frequency_low_reg} + 43'sd32768;
    end
  end

  // Stage 3, average and record
  wire signed [26:0] mean_difference = difference_reg[42:16];
  wire signed [26:0] mean_frequency = frequency_reg[42:16];
  wire [15:0] fraction = first_2_reg + mean_difference[15:0];
  wire        [15:0] frequency = (mean_frequency > 27'sd32767) ? 16'h7fff :
                                 (mean_frequency < -27'sd32768) ? 16'h8000 : mean_frequency[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid_2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_2_reg) begin
      m_record <= {
        48'd0,
        frequency,
        fraction,
        missed_2_reg,
        count_2_reg,
        6'd0,
        1'b0,
        cause_2_reg,
        frame_2_reg,
        terminal_2_reg,
        KIND_REPORT
      };
    end
  end

  // Rounding leaves the low product bits, and the mean never exceeds 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{difference_reg[15:0], frequency_reg[15:0], mean_difference[26:16]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
