// Saturating event counter

module bmcd_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire [ 1:0] increment,
    output reg  [31:0] count
);

  wire [32:0] sum = {1'b0, count} + {31'd0, increment};

  // A clear keeps the events of its own cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      count <= 32'd0;
    end else if (clear) begin
      count <= {30'd0, increment};
    end else if (sum[32]) begin
      count <= 32'hffff_ffff;
    end else begin
      count <= sum[31:0];
    end
  end

endmodule
