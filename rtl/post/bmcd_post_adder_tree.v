// Pipelined adder tree

module bmcd_post_adder_tree #(
    parameter integer COUNT  = 4,
    parameter integer WIDTH  = 33,
    parameter integer LEVELS = 1,
    parameter integer OUT_W  = WIDTH + 2 * LEVELS
) (
    input  wire                   clk,
    input  wire [COUNT*WIDTH-1:0] terms,
    output wire [      OUT_W-1:0] sum
);

  // Nodes at a level, four inputs each
  function integer nodes;
    input integer depth;
    integer count;
    integer index;
    begin
      count = COUNT;
      for (index = 0; index < depth; index = index + 1) begin
        count = (count + 3) / 4;
      end
      nodes = count;
    end
  endfunction

  genvar level;
  genvar node;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [nodes(level)*OUT_W-1:0] values;

      if (level == 0) begin : g_inputs
        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          assign values[node*OUT_W+:OUT_W] = {
            {(OUT_W - WIDTH) {terms[node*WIDTH+WIDTH-1]}}, terms[node*WIDTH+:WIDTH]
          };
        end
      end else begin : g_sums
        for (node = 0; node < nodes(level); node = node + 1) begin : g_node
          localparam integer BELOW = nodes(level - 1);
          localparam integer FIRST = 4 * node;
          wire signed [4*OUT_W-1:0] terms_in;
          wire signed [  OUT_W-1:0] term0;
          wire signed [  OUT_W-1:0] term1;
          wire signed [  OUT_W-1:0] term2;
          wire signed [  OUT_W-1:0] term3;
          reg signed  [  OUT_W-1:0] sum_reg;
          genvar slot;

          // Pad the last node with zeros
          for (slot = 0; slot < 4; slot = slot + 1) begin : g_term
            if (FIRST + slot < BELOW) begin : g_used
              assign terms_in[slot*OUT_W+:OUT_W] = g_level[level-1].values[(FIRST+slot)*OUT_W+:OUT_W];
            end else begin : g_unused
              assign terms_in[slot*OUT_W+:OUT_W] = {OUT_W{1'b0}};
            end
          end

          assign term0 = terms_in[0*OUT_W+:OUT_W];
          assign term1 = terms_in[1*OUT_W+:OUT_W];
          assign term2 = terms_in[2*OUT_W+:OUT_W];
          assign term3 = terms_in[3*OUT_W+:OUT_W];

          always @(posedge clk) begin
            sum_reg <= (term0 + term1) + (term2 + term3);
          end

          assign values[node*OUT_W+:OUT_W] = sum_reg;
        end
      end
    end
  endgenerate

  assign sum = g_level[LEVELS].values[OUT_W-1:0];

endmodule
