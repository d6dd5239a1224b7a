// Corner-turn buffer

module bmcd_post_corner_turn (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire         s_first,
    input  wire [  5:0] s_bin_a,
    input  wire [ 35:0] s_data_a,
    input  wire [  5:0] s_bin_b,
    input  wire [ 35:0] s_data_b,
    input  wire [ 25:0] s_tag,
    input  wire         s_saturated,
    input  wire         s_coef_error,
    input  wire         s_hold_a,
    input  wire         s_hold_b,
    output reg          unit_start,
    output reg          unit_buffer,
    output reg  [  7:0] unit_frame,
    output reg  [ 14:0] unit_index,
    output reg  [ 15:0] tick_written,
    output reg  [415:0] tick_tag,
    output reg  [ 15:0] tick_saturated,
    output reg  [ 15:0] tick_coef_error,
    input  wire         lane0_read,
    input  wire         lane0_buffer,
    input  wire [  7:0] lane0_address,
    output wire [ 31:0] lane0_data,
    input  wire         lane1_read,
    input  wire         lane1_buffer,
    input  wire [  7:0] lane1_address,
    output wire [ 31:0] lane1_data
);

  `include "bmcd_defs.vh"

  localparam integer IN_SHIFT = 2;
  localparam integer SW = BMCD_SAMPLE_W;
  localparam integer XW = BMCD_FFT_W;

  // Scale one 18-bit rail to 16 bits
  function [SW-1:0] scale;
    input [XW-1:0] value;
    reg signed [XW:0] rounded;
    begin
      rounded = ($signed({value[XW-1], value}) + 2) >>> IN_SHIFT;
      if (rounded > $signed(19'sd32767)) begin
        scale = 16'h7fff;
      end else begin
        scale = rounded[SW-1:0];
      end
    end
  endfunction

  // Input registers
  reg in_valid_reg;
  reg in_first_reg;
  reg [5:0] bin_a_reg;
  reg [5:0] bin_b_reg;
  reg [35:0] data_a_reg;
  reg [35:0] data_b_reg;
  reg [BMCD_TAG_W-1:0] tag_reg;
  reg saturated_reg;
  reg coef_error_reg;
  reg hold_a_reg;
  reg hold_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      in_first_reg <= s_valid & s_first;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      bin_a_reg      <= s_bin_a;
      bin_b_reg      <= s_bin_b;
      data_a_reg     <= s_data_a;
      data_b_reg     <= s_data_b;
      tag_reg        <= s_tag;
      saturated_reg  <= s_saturated;
      coef_error_reg <= s_coef_error;
      hold_a_reg     <= s_hold_a;
      hold_b_reg     <= s_hold_b;
    end
  end

  reg [BMCD_FRAME_W-1:0] unit_frame_reg[0:1];
  reg [14:0] unit_index_reg[0:1];

  // Swap buffers when a new unit begins
  reg write_buffer_reg;
  reg write_any_reg;
  reg [2:0] last_tick_reg;
  wire [2:0] tick = tag_reg[2:0];
  wire new_unit = in_first_reg & write_any_reg & ((tick == 3'd0) | (tick <= last_tick_reg));
  wire buffer = new_unit ? ~write_buffer_reg : write_buffer_reg;
  wire [3:0] tick_slot = {buffer, tick};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_buffer_reg <= 1'b0;
      write_any_reg    <= 1'b0;
      last_tick_reg    <= 3'd0;
      unit_start       <= 1'b0;
      unit_buffer      <= 1'b0;
      unit_frame       <= {BMCD_FRAME_W{1'b0}};
      unit_index       <= 15'd0;
      tick_written     <= 16'd0;
    end else begin
      unit_start <= new_unit;
      if (new_unit) begin
        write_buffer_reg                           <= ~write_buffer_reg;
        unit_buffer                                <= write_buffer_reg;
        tick_written[{~write_buffer_reg, 3'd0}+:8] <= 8'd0;
      end
      if (in_first_reg) begin
        write_any_reg           <= 1'b1;
        last_tick_reg           <= tick;
        tick_written[tick_slot] <= 1'b1;
      end
      if (new_unit) begin
        unit_frame <= unit_frame_reg[write_buffer_reg];
        unit_index <= unit_index_reg[write_buffer_reg];
      end
    end
  end

  // Unit tag of each buffer, from its first tick
  always @(posedge clk) begin
    if (in_first_reg & (new_unit | ~write_any_reg)) begin
      unit_frame_reg[buffer] <= tag_reg[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W];
      unit_index_reg[buffer] <= tag_reg[BMCD_TICK_W-1:3];
    end
  end

  always @(posedge clk) begin
    if (in_first_reg) begin
      tick_tag[tick_slot*BMCD_TAG_W+:BMCD_TAG_W] <= tag_reg;
      tick_saturated[tick_slot]                  <= saturated_reg;
      tick_coef_error[tick_slot]                 <= coef_error_reg;
    end
  end

  // Four banks, one per buffer and slot half
  wire [31:0] sample_a = {scale(data_a_reg[35:18]), scale(data_a_reg[17:0])};
  wire [31:0] sample_b = {scale(data_b_reg[35:18]), scale(data_b_reg[17:0])};
  wire [127:0] bank_data;
  reg lane0_buffer1_reg;
  reg lane0_buffer2_reg;
  reg lane1_buffer1_reg;
  reg lane1_buffer2_reg;
  genvar bank;

  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam integer BANK_BUFFER = bank / 2;
      localparam integer BANK_HALF = bank % 2;
      wire in_buffer = in_valid_reg & (buffer == BANK_BUFFER[0]);
      wire want_a = in_buffer & (bin_a_reg[5] == BANK_HALF[0]);
      wire want_b = in_buffer & (bin_b_reg[5] == BANK_HALF[0]) & ~want_a;

      // Skip the bins that the FFT held for idle slots
      wire write_a = want_a & ~hold_a_reg;
      wire write_b = want_b & ~hold_b_reg;
      wire read = (BANK_HALF == 0) ? (lane0_read & (lane0_buffer == BANK_BUFFER[0])) :
          (lane1_read & (lane1_buffer == BANK_BUFFER[0]));
      wire [7:0] read_address = (BANK_HALF == 0) ? lane0_address : lane1_address;
      wire [7:0] write_address = want_a ? {tick, bin_a_reg[4:0]} : {tick, bin_b_reg[4:0]};

      bmcd_ram_sp #(
          .DEPTH     (256),
          .WIDTH     (32),
          .OUTPUT_REG(1)
      ) ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (write_a | write_b | read),
          .write     (write_a | write_b),
          .address   ((write_a | write_b) ? write_address : read_address),
          .write_data(want_a ? sample_a : sample_b),
          .read_data (bank_data[bank*32+:32])
      );
    end
  endgenerate

  // Read data from the buffer read two cycles ago
  always @(posedge clk) begin
    lane0_buffer1_reg <= lane0_buffer;
    lane0_buffer2_reg <= lane0_buffer1_reg;
    lane1_buffer1_reg <= lane1_buffer;
    lane1_buffer2_reg <= lane1_buffer1_reg;
  end

  assign lane0_data = lane0_buffer2_reg ? bank_data[2*32+:32] : bank_data[0*32+:32];
  assign lane1_data = lane1_buffer2_reg ? bank_data[3*32+:32] : bank_data[1*32+:32];

endmodule
