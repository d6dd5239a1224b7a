// Free-data stand-in for the single-port RAM wrapper

// Read data is left undriven and becomes a free input of the proof, so the
// properties that use it hold for any memory contents.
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

  wire [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule
