// Small flop FIFO

module bmcd_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] head,
    output wire               empty,
    output wire               full,
    output wire [COUNT_W-1:0] count
);

  localparam integer POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [    WIDTH-1:0] entry_reg              [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [  COUNT_W-1:0] count_reg;

  wire                 do_push = push & ~full;
  wire                 do_pop = pop & ~empty;

  // Step a pointer round the ring
  function [POINTER_W-1:0] advance;
    input [POINTER_W-1:0] pointer;
    begin
      if (pointer == DEPTH[POINTER_W-1:0] - 1'b1) begin
        advance = {POINTER_W{1'b0}};
      end else begin
        advance = pointer + 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_pointer_reg <= advance(write_pointer_reg);
      end
      if (do_pop) begin
        read_pointer_reg <= advance(read_pointer_reg);
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      entry_reg[write_pointer_reg] <= push_data;
    end
  end

  assign head  = entry_reg[read_pointer_reg];
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign full  = (count_reg == DEPTH[COUNT_W-1:0]);
  assign count = count_reg;

endmodule
