// Saturating event counter

module bmcd_in_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        increment,
    input  wire        clear,
    output wire [31:0] count
);

  localparam integer COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  reg [COUNT_W-1:0] count_reg;

  // Keep the event of a clear cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (clear) begin
      count_reg <= {{(COUNT_W - 1) {1'b0}}, increment};
    end else if (increment && count_reg != COUNT_MAX) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign count = count_reg;

endmodule
