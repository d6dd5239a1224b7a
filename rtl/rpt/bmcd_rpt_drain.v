// Report averaging

module bmcd_rpt_drain (
    clk,
    rst_n,
    s_valid,
    s_terminal,
    s_frame,
    s_entry,
    m_valid,
    m_record
);

  `include "bmcd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  input wire [BMCD_TERMINAL_W-1:0] s_terminal;
  input wire [BMCD_FRAME_W-1:0] s_frame;
  input wire [BMCD_ENTRY_W-1:0] s_entry;
  output reg m_valid;
  output reg [BMCD_RECORD_W-1:0] m_record;

  localparam integer COUNTS = 1 << BMCD_COUNT_W;
  localparam integer RECIPROCAL_W = 17;
  localparam integer PART_W = BMCD_SUM_W + 10;
  localparam integer TOTAL_W = PART_W + 9;
  localparam integer MEAN_W = TOTAL_W - 16;

  // Reciprocal of the count, zero for none
  wire [RECIPROCAL_W-1:0] reciprocal[0:COUNTS-1];
  genvar count_index;
  generate
    for (count_index = 0; count_index < COUNTS; count_index = count_index + 1) begin : g_reciprocal
      if (count_index == 0) begin : g_none
        assign reciprocal[count_index] = {RECIPROCAL_W{1'b0}};
      end else begin : g_value
        localparam integer VALUE = (131072 + count_index) / (2 * count_index);
        assign reciprocal[count_index] = VALUE[RECIPROCAL_W-1:0];
      end
    end
  endgenerate

  wire [BMCD_FRACTION_W-1:0] entry_first = s_entry[BMCD_ENTRY_FIRST_LSB+:BMCD_FRACTION_W];
  wire signed [BMCD_SUM_W-1:0] entry_differences = s_entry[BMCD_ENTRY_DIFF_LSB+:BMCD_SUM_W];
  wire signed [BMCD_SUM_W-1:0] entry_frequencies = s_entry[BMCD_ENTRY_FREQ_LSB+:BMCD_SUM_W];
  wire [BMCD_COUNT_W-1:0] entry_count = s_entry[BMCD_ENTRY_COUNT_LSB+:BMCD_COUNT_W];
  wire [RECIPROCAL_W-1:0] entry_reciprocal = reciprocal[entry_count];

  // Clock each stage only when it takes an entry
  wire valid_clk;
  wire stage_1_clk;
  wire stage_2_clk;
  wire stage_3_clk;
  reg valid_1_reg;
  reg valid_2_reg;

  bmcd_clock_gate valid_gate (
      .clk        (clk),
      .enable     (~rst_n | s_valid | valid_1_reg | valid_2_reg | m_valid),
      .test_enable(1'b0),
      .gated_clk  (valid_clk)
  );

  bmcd_clock_gate stage_1_gate (
      .clk        (clk),
      .enable     (s_valid),
      .test_enable(1'b0),
      .gated_clk  (stage_1_clk)
  );

  bmcd_clock_gate stage_2_gate (
      .clk        (clk),
      .enable     (valid_1_reg),
      .test_enable(1'b0),
      .gated_clk  (stage_2_clk)
  );

  bmcd_clock_gate stage_3_gate (
      .clk        (clk),
      .enable     (valid_2_reg),
      .test_enable(1'b0),
      .gated_clk  (stage_3_clk)
  );

  always @(posedge valid_clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      m_valid     <= 1'b0;
    end else begin
      valid_1_reg <= s_valid;
      valid_2_reg <= valid_1_reg;
      m_valid     <= valid_2_reg;
    end
  end

  // Stage 1, partial products
  localparam integer EXTEND_W = TOTAL_W - PART_W;

  reg [BMCD_TERMINAL_W-1:0] terminal_1_reg;
  reg [BMCD_FRAME_W-1:0] frame_1_reg;
  reg [BMCD_FRACTION_W-1:0] first_1_reg;
  reg [BMCD_COUNT_W-1:0] count_1_reg;
  reg [BMCD_COUNT_W-1:0] missed_1_reg;
  reg [BMCD_CAUSE_W-1:0] cause_1_reg;
  reg signed [PART_W-1:0] difference_high_reg;
  reg signed [PART_W-1:0] difference_low_reg;
  reg signed [PART_W-1:0] frequency_high_reg;
  reg signed [PART_W-1:0] frequency_low_reg;

  always @(posedge stage_1_clk) begin
    terminal_1_reg <= s_terminal;
    frame_1_reg <= s_frame;
    first_1_reg <= entry_first;
    count_1_reg <= entry_count;
    missed_1_reg <= s_entry[BMCD_ENTRY_MISSED_LSB+:BMCD_COUNT_W];
    cause_1_reg <= s_entry[BMCD_ENTRY_CAUSE_LSB+:BMCD_CAUSE_W];
    difference_high_reg <= entry_differences * $signed({1'b0, entry_reciprocal[RECIPROCAL_W-1:8]});
    difference_low_reg <= entry_differences * $signed({1'b0, entry_reciprocal[7:0]});
    frequency_high_reg <= entry_frequencies * $signed({1'b0, entry_reciprocal[RECIPROCAL_W-1:8]});
    frequency_low_reg <= entry_frequencies * $signed({1'b0, entry_reciprocal[7:0]});
  end

  // Stage 2, products with the rounding constant
  reg [BMCD_TERMINAL_W-1:0] terminal_2_reg;
  reg [BMCD_FRAME_W-1:0] frame_2_reg;
  reg [BMCD_FRACTION_W-1:0] first_2_reg;
  reg [BMCD_COUNT_W-1:0] count_2_reg;
  reg [BMCD_COUNT_W-1:0] missed_2_reg;
  reg [BMCD_CAUSE_W-1:0] cause_2_reg;
  reg signed [TOTAL_W-1:0] difference_reg;
  reg signed [TOTAL_W-1:0] frequency_reg;

  localparam signed [TOTAL_W-1:0] ROUNDING = 32768;

  always @(posedge stage_2_clk) begin
    terminal_2_reg <= terminal_1_reg;
    frame_2_reg <= frame_1_reg;
    first_2_reg <= first_1_reg;
    count_2_reg <= count_1_reg;
    missed_2_reg <= missed_1_reg;
    cause_2_reg <= cause_1_reg;
    difference_reg <= ({{EXTEND_W{difference_high_reg[PART_W-1]}}, difference_high_reg} <<< 8) +
                      {{EXTEND_W{difference_low_reg[PART_W-1]}}, difference_low_reg} + ROUNDING;
    frequency_reg  <= ({{EXTEND_W{frequency_high_reg[PART_W-1]}}, frequency_high_reg} <<< 8) +
                      {{EXTEND_W{frequency_low_reg[PART_W-1]}}, frequency_low_reg} + ROUNDING;
  end

  // Stage 3, average and record
  wire signed [MEAN_W-1:0] mean_difference = difference_reg[TOTAL_W-1:16];
  wire signed [MEAN_W-1:0] mean_frequency = frequency_reg[TOTAL_W-1:16];
  wire [BMCD_FRACTION_W-1:0] fraction = first_2_reg + mean_difference[BMCD_FRACTION_W-1:0];
  wire [BMCD_MEAS_FREQ_W-1:0] frequency = (mean_frequency > 32767) ? 16'h7fff :
                                          (mean_frequency < -32768) ? 16'h8000 :
                                          mean_frequency[BMCD_MEAS_FREQ_W-1:0];

  always @(posedge stage_3_clk) begin
    m_record <= {BMCD_RECORD_W{1'b0}};
    m_record[BMCD_REC_KIND_LSB+:2] <= BMCD_RECORD_REPORT;
    m_record[BMCD_REC_TERMINAL_LSB+:BMCD_TERMINAL_W] <= terminal_2_reg;
    m_record[BMCD_REC_FRAME_LSB+:BMCD_FRAME_W] <= frame_2_reg;
    m_record[BMCD_REC_CAUSE_LSB+:BMCD_CAUSE_W] <= cause_2_reg;
    m_record[BMCD_REC_COUNT_LSB+:BMCD_COUNT_W] <= count_2_reg;
    m_record[BMCD_REC_MISSED_LSB+:BMCD_COUNT_W] <= missed_2_reg;
    m_record[BMCD_REC_FRACTION_LSB+:BMCD_FRACTION_W] <= fraction;
    m_record[BMCD_REC_FREQ_LSB+:BMCD_MEAS_FREQ_W] <= frequency;
  end

  // Rounding leaves the low product bits, and the mean never exceeds 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{difference_reg[15:0], frequency_reg[15:0], mean_difference[MEAN_W-1:16]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
