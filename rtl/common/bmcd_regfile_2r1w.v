// Two-read one-write register file

module bmcd_regfile_2r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 24,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_address,
    input  wire [ WIDTH-1:0] write_data,
    input  wire [ DEPTH-1:0] read_select_a,
    output reg  [ WIDTH-1:0] read_data_a,
    input  wire [ DEPTH-1:0] read_select_b,
    output reg  [ WIDTH-1:0] read_data_b
);

  wire [DEPTH*WIDTH-1:0] words;
  genvar word;
  integer index;

  // Word registers, each on its own gated clock
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      localparam [ADDR_W-1:0] WORD_ADDRESS = word;
      wire             word_write;
      wire             word_clk;
      reg  [WIDTH-1:0] word_reg;

      assign word_write = write_enable & (write_address == WORD_ADDRESS);

      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (word_write),
          .test_enable(1'b0),
          .gated_clk  (word_clk)
      );

      always @(posedge word_clk) begin
        word_reg <= write_data;
      end

      assign words[word*WIDTH+:WIDTH] = word_reg;
    end
  endgenerate

  // Two one-hot read ports
  // An AND-OR read switches only the words whose select changes, where a
  // binary mux tree switches every level each time the address moves.
  always @(*) begin
    read_data_a = {WIDTH{1'b0}};
    read_data_b = {WIDTH{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      read_data_a = read_data_a | (words[index*WIDTH+:WIDTH] & {WIDTH{read_select_a[index]}});
      read_data_b = read_data_b | (words[index*WIDTH+:WIDTH] & {WIDTH{read_select_b[index]}});
    end
  end

endmodule
