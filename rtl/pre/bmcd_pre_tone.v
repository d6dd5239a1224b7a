// Preamble tone sums

module bmcd_pre_tone #(
    parameter integer SUM_W = 22
) (
    input  wire [       31:0] on_sample,
    input  wire [       31:0] off_sample,
    input  wire [4*SUM_W-1:0] sums,
    input  wire               clear,
    input  wire               accumulate,
    input  wire               odd_pair,
    output reg  [4*SUM_W-1:0] sums_next
);

  wire signed [     15:0] on_i = on_sample[15:0];
  wire signed [     15:0] on_q = on_sample[31:16];
  wire signed [     15:0] off_i = off_sample[15:0];
  wire signed [     15:0] off_q = off_sample[31:16];
  wire signed [SUM_W-1:0] on_i_wide = {{(SUM_W - 16) {on_i[15]}}, on_i};
  wire signed [SUM_W-1:0] on_q_wide = {{(SUM_W - 16) {on_q[15]}}, on_q};
  wire signed [SUM_W-1:0] off_i_wide = {{(SUM_W - 16) {off_i[15]}}, off_i};
  wire signed [SUM_W-1:0] off_q_wide = {{(SUM_W - 16) {off_q[15]}}, off_q};

  // Terms of the pair in the P and Q sums
  wire signed [SUM_W-1:0] step                                             [0:3];

  assign step[0] = on_i_wide + off_q_wide;
  assign step[1] = on_q_wide - off_i_wide;
  assign step[2] = on_i_wide - off_q_wide;
  assign step[3] = on_q_wide + off_i_wide;

  // Add even pairs and subtract odd ones
  reg signed [SUM_W-1:0] sum;
  integer part;

  always @(*) begin
    for (part = 0; part < 4; part = part + 1) begin
      sum = sums[part*SUM_W+:SUM_W];
      if (clear) begin
        sums_next[part*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end else if (accumulate) begin
        sums_next[part*SUM_W+:SUM_W] = odd_pair ? sum - step[part] : sum + step[part];
      end else begin
        sums_next[part*SUM_W+:SUM_W] = sum;
      end
    end
  end

endmodule
