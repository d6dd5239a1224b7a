// One-read one-write RAM

module bmcd_ram_1r1w #(
    parameter integer DEPTH      = 64,
    parameter integer WIDTH      = 32,
    parameter integer OUTPUT_REG = 1,
    parameter integer MACRO      = -1,
    parameter integer ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              read_enable,
    input  wire [ADDR_W-1:0] read_address,
    output wire [ WIDTH-1:0] read_data,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_address,
    input  wire [ WIDTH-1:0] write_data
);

  `include "bmcd_ram_macros.vh"

  localparam integer USE_MACROS = (DEPTH * WIDTH > BMCD_FLOP_RAM_BITS) ? 1 : 0;

  wire [WIDTH-1:0] array_data;

  generate
    if (USE_MACROS == 0) begin : g_flops
      wire [DEPTH*WIDTH-1:0] words;
      wire                   read_clk;
      reg  [      WIDTH-1:0] read_reg;
      genvar word;

      // Clock each word only when written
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

      // Read the word as it was before this edge
      bmcd_clock_gate read_gate (
          .clk        (clk),
          .enable     (read_enable),
          .test_enable(1'b0),
          .gated_clk  (read_clk)
      );

      always @(posedge read_clk) begin
        read_reg <= words[read_address*WIDTH+:WIDTH];
      end

      assign array_data = read_reg;

    end else begin : g_macros
      localparam integer MACRO_INDEX = (MACRO >= 0) ? MACRO : bmcd_best_macro(DEPTH, WIDTH, 1);
      localparam integer MACRO_DEPTH = bmcd_rf_depth(MACRO_INDEX);
      localparam integer MACRO_WIDTH = bmcd_rf_width(MACRO_INDEX);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer ROWS = bmcd_tiles(DEPTH, MACRO_DEPTH);
      localparam integer COLUMNS = bmcd_tiles(WIDTH, MACRO_WIDTH);
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;

      wire [ MACRO_ADDR_W-1:0] macro_read_address;
      wire [ MACRO_ADDR_W-1:0] macro_write_address;
      wire [        ROW_W-1:0] read_row;
      wire [        ROW_W-1:0] write_row;
      reg  [        ROW_W-1:0] read_row_reg;
      wire [     PADDED_W-1:0] padded_data;
      wire [ROWS*PADDED_W-1:0] row_data;
      wire [     PADDED_W-1:0] selected_data;
      genvar tile_row;
      genvar tile_column;

      // Split the addresses
      if (ROWS > 1) begin : g_rows
        assign macro_read_address = read_address[MACRO_ADDR_W-1:0];
        assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
        assign read_row = read_address[ADDR_W-1:MACRO_ADDR_W];
        assign write_row = write_address[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_read_address = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, read_address};
        assign macro_write_address = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, write_address};
        assign read_row = 1'b0;
        assign write_row = 1'b0;
      end else begin : g_single
        assign macro_read_address = read_address[MACRO_ADDR_W-1:0];
        assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
        assign read_row = 1'b0;
        assign write_row = 1'b0;
      end

      // Pad to whole macros
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_data = {{(PADDED_W - WIDTH) {1'b0}}, write_data};
      end else begin : g_no_pad
        assign padded_data = write_data;
      end

      // Clock each port of a macro row only when used
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = tile_row;
        wire row_read;
        wire row_write;
        wire row_read_clk;
        wire row_write_clk;

        assign row_read  = read_enable & (read_row == ROW_INDEX);
        assign row_write = write_enable & (write_row == ROW_INDEX);

        bmcd_clock_gate read_gate (
            .clk        (clk),
            .enable     (row_read),
            .test_enable(1'b0),
            .gated_clk  (row_read_clk)
        );

        bmcd_clock_gate write_gate (
            .clk        (clk),
            .enable     (row_write),
            .test_enable(1'b0),
            .gated_clk  (row_write_clk)
        );

        for (tile_column = 0; tile_column < COLUMNS; tile_column = tile_column + 1) begin : g_column
          bmcd_ram_rf_tile #(
              .MACRO (MACRO_INDEX),
              .ADDR_W(MACRO_ADDR_W),
              .WIDTH (MACRO_WIDTH)
          ) tile (
              .read_clk     (row_read_clk),
              .read_enable  (row_read),
              .read_address (macro_read_address),
              .read_data    (row_data[tile_row*PADDED_W+tile_column*MACRO_WIDTH+:MACRO_WIDTH]),
              .write_clk    (row_write_clk),
              .write_enable (row_write),
              .write_address(macro_write_address),
              .write_data   (padded_data[tile_column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Remember the row for the read mux
      always @(posedge clk) begin
        if (!rst_n) begin
          read_row_reg <= {ROW_W{1'b0}};
        end else if (read_enable) begin
          read_row_reg <= read_row;
        end
      end

      assign selected_data = row_data[read_row_reg*PADDED_W+:PADDED_W];
      assign array_data = selected_data[WIDTH-1:0];

      // Sink the unused padding bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_padding = ^selected_data;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Register the output
  generate
    if (OUTPUT_REG != 0) begin : g_output
      reg              read_reg;
      wire             output_clk;
      reg  [WIDTH-1:0] output_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_reg <= 1'b0;
        end else begin
          read_reg <= read_enable;
        end
      end

      bmcd_clock_gate output_gate (
          .clk        (clk),
          .enable     (read_reg),
          .test_enable(1'b0),
          .gated_clk  (output_clk)
      );

      always @(posedge output_clk) begin
        output_reg <= array_data;
      end

      assign read_data = output_reg;
    end else begin : g_direct
      assign read_data = array_data;
    end
  endgenerate

  // Sink the reset where nothing uses it
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_reset = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
