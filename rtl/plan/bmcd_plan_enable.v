// Plan slot enables

module bmcd_plan_enable #(
    parameter integer BUILD_A = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        event_unit_start,
    input  wire [12:0] event_abs_unit,
    input  wire        enable_write,
    input  wire [ 5:0] enable_slot,
    input  wire [ 1:0] enable_rate,
    input  wire [ 1:0] enable_type,
    input  wire [ 8:0] enable_length,
    input  wire [12:0] enable_start_unit,
    output wire [63:0] plan_slot_enable,
    output wire [63:0] plan_slot_enable_early
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam integer UNIT_W = 13;
  localparam integer LEAD_SYMBOLS = 8;
  localparam integer DECISION_SYMBOLS = 16;
  localparam integer WINDOW_SYMBOLS = 8;
  localparam integer FILTER_START = 24;
  localparam integer HEADER_SYMBOLS = (BUILD_A != 0) ? 56 : 0;

  // Margins in ticks at 2, 4 and 8 ticks per symbol
  localparam integer OPEN_0 = LEAD_SYMBOLS * 2 + BMCD_CHAIN_DELAY_4096 - FILTER_START;
  localparam integer OPEN_1 = LEAD_SYMBOLS * 4 + BMCD_CHAIN_DELAY_2048 - FILTER_START;
  localparam integer OPEN_2 = LEAD_SYMBOLS * 8 + BMCD_CHAIN_DELAY_1024 - FILTER_START;
  localparam integer OPEN_UNITS_0 = (OPEN_0 + 7) / 8;
  localparam integer OPEN_UNITS_1 = (OPEN_1 + 7) / 8;
  localparam integer OPEN_UNITS_2 = (OPEN_2 + 7) / 8;
  localparam integer CLOSE_DATA_0 = DECISION_SYMBOLS * 2 + BMCD_CHAIN_DELAY_4096;
  localparam integer CLOSE_DATA_1 = DECISION_SYMBOLS * 4 + BMCD_CHAIN_DELAY_2048;
  localparam integer CLOSE_DATA_2 = DECISION_SYMBOLS * 8 + BMCD_CHAIN_DELAY_1024;
  localparam integer CLOSE_ACQ_0 = WINDOW_SYMBOLS * 2 + BMCD_CHAIN_DELAY_4096;
  localparam integer CLOSE_ACQ_1 = WINDOW_SYMBOLS * 4 + BMCD_CHAIN_DELAY_2048;
  localparam integer CLOSE_ACQ_2 = WINDOW_SYMBOLS * 8 + BMCD_CHAIN_DELAY_1024;
  localparam integer CLOSE_SYNC_0 = BMCD_CHAIN_DELAY_4096;
  localparam integer CLOSE_SYNC_1 = BMCD_CHAIN_DELAY_2048;
  localparam integer CLOSE_SYNC_2 = BMCD_CHAIN_DELAY_1024;

  reg  [UNIT_W-1:0] open_units;
  reg  [       8:0] close_ticks;
  wire [       9:0] air_symbols;
  wire [      12:0] length_ticks;
  wire [      12:0] end_ticks;
  wire [UNIT_W-1:0] open_unit;
  wire [UNIT_W-1:0] close_unit;
  wire [UNIT_W-1:0] block;
  wire [UNIT_W-1:0] written_wait;
  wire [UNIT_W-1:0] written_left;
  wire              written_coming;
  genvar slot;

  // Margins of the written burst
  always @(*) begin
    case (enable_rate)
      BMCD_RATE_4096: open_units = OPEN_UNITS_0[UNIT_W-1:0];
      BMCD_RATE_2048: open_units = OPEN_UNITS_1[UNIT_W-1:0];
      default: open_units = OPEN_UNITS_2[UNIT_W-1:0];
    endcase
    case ({
      enable_type, enable_rate
    })
      {BMCD_TYPE_DATA, BMCD_RATE_4096} : close_ticks = CLOSE_DATA_0[8:0];
      {BMCD_TYPE_DATA, BMCD_RATE_2048} : close_ticks = CLOSE_DATA_1[8:0];
      {BMCD_TYPE_DATA, BMCD_RATE_1024} : close_ticks = CLOSE_DATA_2[8:0];
      {BMCD_TYPE_ACQ, BMCD_RATE_4096} : close_ticks = CLOSE_ACQ_0[8:0];
      {BMCD_TYPE_ACQ, BMCD_RATE_2048} : close_ticks = CLOSE_ACQ_1[8:0];
      {BMCD_TYPE_ACQ, BMCD_RATE_1024} : close_ticks = CLOSE_ACQ_2[8:0];
      {BMCD_TYPE_SYNC, BMCD_RATE_4096} : close_ticks = CLOSE_SYNC_0[8:0];
      {BMCD_TYPE_SYNC, BMCD_RATE_2048} : close_ticks = CLOSE_SYNC_1[8:0];
      default: close_ticks = CLOSE_SYNC_2[8:0];
    endcase
  end

  // Add the preamble and unique word of a build A data burst
  assign air_symbols = {1'b0, enable_length} +
      ((enable_type == BMCD_TYPE_DATA) ? HEADER_SYMBOLS[9:0] : 10'd0);
  assign length_ticks = {3'b000, air_symbols} << (enable_rate + 1'b1);
  assign end_ticks = length_ticks + {4'b0000, close_ticks} - 1'b1;
  assign open_unit = enable_start_unit - open_units;
  assign close_unit = enable_start_unit + {3'b000, end_ticks[12:3]};

  // Ticks within the closing block
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_end = ^end_ticks[2:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Block being decided, and the coming block of the current unit
  assign block = event_abs_unit - 1'b1;

  // Written burst in the coming block
  assign written_wait = event_abs_unit - open_unit;
  assign written_left = close_unit - event_abs_unit;
  assign written_coming = ~written_wait[UNIT_W-1] & ~written_left[UNIT_W-1];

  // Per-slot intervals
  generate
    for (slot = 0; slot < BMCD_SLOTS; slot = slot + 1) begin : g_slot
      localparam [5:0] SLOT_INDEX = slot;
      reg               current_valid_reg;
      reg  [UNIT_W-1:0] current_close_reg;
      reg               next_valid_reg;
      reg  [UNIT_W-1:0] next_open_reg;
      reg  [UNIT_W-1:0] next_close_reg;
      wire [UNIT_W-1:0] current_left;
      wire [UNIT_W-1:0] next_wait;
      wire [UNIT_W-1:0] next_left;
      wire [UNIT_W-1:0] close_order;
      wire              current_on;
      wire              next_open;
      wire              next_on;
      wire              next_later;
      wire              current_coming;
      wire              next_coming;
      reg               enable_reg;
      reg               early_reg;
      wire              slot_write;
      wire              slot_clk;

      // Wrapping comparisons against the block
      assign current_left = current_close_reg - block;
      assign next_wait = block - next_open_reg;
      assign next_left = next_close_reg - block;
      assign close_order = next_close_reg - current_close_reg;
      assign current_on = current_valid_reg & ~current_left[UNIT_W-1];
      assign next_open = next_valid_reg & ~next_wait[UNIT_W-1];
      assign next_on = next_open & ~next_left[UNIT_W-1];
      assign next_later = ~current_valid_reg | ~close_order[UNIT_W-1];

      // The same intervals one block later
      assign current_coming = current_on & (current_left != {UNIT_W{1'b0}});
      assign next_coming = next_valid_reg & (~next_wait[UNIT_W-1] | (&next_wait)) &
          ~next_left[UNIT_W-1] & (next_left != {UNIT_W{1'b0}});

      // Clock the slot at unit starts, its own writes and clears
      assign slot_write = enable_write & (enable_slot == SLOT_INDEX);

      bmcd_clock_gate slot_gate (
          .clk        (clk),
          .enable     (~rst_n | clear | event_unit_start | slot_write),
          .test_enable(1'b0),
          .gated_clk  (slot_clk)
      );

      always @(posedge slot_clk) begin
        if (!rst_n || clear) begin
          current_valid_reg <= 1'b0;
          current_close_reg <= {UNIT_W{1'b0}};
          next_valid_reg <= 1'b0;
          next_open_reg <= {UNIT_W{1'b0}};
          next_close_reg <= {UNIT_W{1'b0}};
          enable_reg <= 1'b0;
          early_reg <= 1'b0;
        end else if (event_unit_start) begin
          enable_reg <= current_on | next_on;
          early_reg  <= current_coming | next_coming;
          if (next_open) begin
            current_valid_reg <= 1'b1;
            current_close_reg <= next_later ? next_close_reg : current_close_reg;
            next_valid_reg <= 1'b0;
          end else if (~current_on) begin
            current_valid_reg <= 1'b0;
          end
        end else if (slot_write) begin
          early_reg <= current_coming | written_coming;
          next_valid_reg <= 1'b1;
          next_open_reg <= open_unit;
          next_close_reg <= close_unit;
        end
      end

      assign plan_slot_enable[slot] = enable_reg;
      assign plan_slot_enable_early[slot] = early_reg;
    end
  endgenerate

endmodule
