// Two-input flop FIFO

module bmcd_fifo2 #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push0,
    input  wire [          WIDTH-1:0] push0_data,
    input  wire                       push1,
    input  wire [          WIDTH-1:0] push1_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] head,
    output wire                       empty,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       overrun
);

  localparam integer POINTER_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  reg  [    WIDTH-1:0] entry_reg                                 [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [  COUNT_W-1:0] count_reg;

  wire                 do_pop = pop & ~empty;
  wire [          1:0] pushes = {1'b0, push0} + {1'b0, push1};
  wire [POINTER_W-1:0] second_pointer = write_pointer_reg + 1'b1;

  localparam [COUNT_W+1:0] LIMIT = DEPTH[COUNT_W+1:0];
  wire [COUNT_W+1:0] demand = {2'b00, count_reg} + {{COUNT_W{1'b0}}, pushes};
  wire [COUNT_W+1:0] room = LIMIT + {{(COUNT_W + 1) {1'b0}}, do_pop};

  // Depth must be a power of two, so the pointers wrap by themselves
  assign overrun = (demand > room);

  // Lane 0 goes first when both push
  always @(posedge clk) begin
    if (push0) begin
      entry_reg[write_pointer_reg] <= push0_data;
    end
    if (push1) begin
      entry_reg[push0?second_pointer : write_pointer_reg] <= push1_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_reg + {{(POINTER_W - 2) {1'b0}}, pushes};
      read_pointer_reg <= read_pointer_reg + {{(POINTER_W - 1) {1'b0}}, do_pop};
      count_reg <= count_reg + {{(COUNT_W - 2) {1'b0}}, pushes} - {{(COUNT_W - 1) {1'b0}}, do_pop};
    end
  end

  assign head  = entry_reg[read_pointer_reg];
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign count = count_reg;

endmodule
