// Single-clock model of the single-port RAM wrapper

// The wrapper gates the clock of each word and of the read register. A prover
// with one clock would load them every cycle, so this model uses clock enables
// instead and keeps the wrapper's read, write-through and output register.
module bmcd_ram_sp #(
    parameter integer DEPTH      = 64,
    parameter integer WIDTH      = 32,
    parameter integer OUTPUT_REG = 1,
    parameter integer MACRO      = -1,
    parameter integer ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] address,
    input  wire [ WIDTH-1:0] write_data,
    output wire [ WIDTH-1:0] read_data
);

  wire [DEPTH*WIDTH-1:0] words;
  reg  [      WIDTH-1:0] read_reg;
  genvar word;

  // Write one word
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      localparam [ADDR_W-1:0] WORD_ADDRESS = word;
      reg [WIDTH-1:0] word_reg;

      always @(posedge clk) begin
        if (enable & write & (address == WORD_ADDRESS)) begin
          word_reg <= write_data;
        end
      end

      assign words[word*WIDTH+:WIDTH] = word_reg;
    end
  endgenerate

  // Read, or pass the write through
  always @(posedge clk) begin
    if (enable) begin
      read_reg <= write ? write_data : words[address*WIDTH+:WIDTH];
    end
  end

  // Register the output
  generate
    if (OUTPUT_REG != 0) begin : g_output
      reg             access_reg;
      reg [WIDTH-1:0] output_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          access_reg <= 1'b0;
        end else begin
          access_reg <= enable;
        end
      end

      always @(posedge clk) begin
        if (access_reg) begin
          output_reg <= read_reg;
        end
      end

      assign read_data = output_reg;
    end else begin : g_direct
      assign read_data = read_reg;
    end
  endgenerate

endmodule
