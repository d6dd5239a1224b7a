// Branch output reorder buffer

module bmcd_pfb_reorder (
    input  wire        clk,
    input  wire        write_valid,
    input  wire        write_bank,
    input  wire [ 5:0] write_index_forward,
    input  wire [35:0] write_point_forward,
    input  wire [ 5:0] write_index_reverse,
    input  wire [35:0] write_point_reverse,
    input  wire        read_bank,
    input  wire [ 4:0] read_cycle,
    output wire [35:0] read_point_low,
    output wire [35:0] read_point_high
);

  `include "bmcd_defs.vh"

  localparam integer POINT_W = 2 * BMCD_PFB_W;
  localparam integer INDEX_W = BMCD_PHASE_W;
  localparam integer WORDS = 2 * BMCD_BRANCHES;

  // Words are ordered {bank, u index}, so u[t] and u[t + 32] of a bank are
  // 32 words apart.
  wire [WORDS*POINT_W-1:0] words;
  genvar word;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [INDEX_W:0] WORD_INDEX = word;
      wire               forward_hit;
      wire               reverse_hit;
      wire               word_clk;
      reg  [POINT_W-1:0] word_reg;

      assign forward_hit = write_valid && {write_bank, write_index_forward} == WORD_INDEX;
      assign reverse_hit = write_valid && {write_bank, write_index_reverse} == WORD_INDEX;

      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (forward_hit | reverse_hit),
          .test_enable(1'b0),
          .gated_clk  (word_clk)
      );

      always @(posedge word_clk) begin
        word_reg <= forward_hit ? write_point_forward : write_point_reverse;
      end

      assign words[word*POINT_W+:POINT_W] = word_reg;
    end
  endgenerate

  // Read u[t] and u[t + 32]
  assign read_point_low  = words[{read_bank, 1'b0, read_cycle}*POINT_W+:POINT_W];
  assign read_point_high = words[{read_bank, 1'b1, read_cycle}*POINT_W+:POINT_W];

endmodule
