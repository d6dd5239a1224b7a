// Lane output and tag correction

module bmcd_post_output #(
    parameter integer LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [71:0] frame_lengths,
    input  wire [40:0] in_info,
    input  wire [31:0] in_data,
    input  wire        marker_push,
    input  wire [69:0] marker_record,
    input  wire        erase_push,
    input  wire [69:0] erase_record,
    output wire        erase_idle,
    output reg         m_valid,
    output reg         m_marker,
    output reg  [ 5:0] m_slot,
    output reg  [25:0] m_tag,
    output reg  [ 1:0] m_rate,
    output reg         m_on_time,
    output reg  [31:0] m_data,
    output reg         m_saturated,
    output reg         m_coef_error,
    output reg  [67:0] m_desc
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  localparam integer FIFO_DEPTH = 16;
  localparam integer FIFO_W = 4;
  localparam integer ERASE_DEPTH = 33;

  wire data_clk;
  wire in_beat = in_info[INFO_BEAT];
  reg [INFO_W-1:0] info1_reg;
  reg [INFO_W-1:0] info2_reg;
  reg [POST_SAMPLE_W-1:0] data1_reg;
  reg [POST_SAMPLE_W-1:0] data2_reg;
  reg [BMCD_TAG_W-1:0] corrected_reg;
  reg [FIFO_W-1:0] write_pointer_reg;
  reg [FIFO_W-1:0] read_pointer_reg;
  wire [MARKER_W-1:0] marker_data;
  wire pop = in_beat & in_info[INFO_MARKER];
  wire erase_empty;
  wire erase_send;
  wire [MARKER_W-1:0] erase_head;

  bmcd_clock_gate gate (
      .clk(clk),
      .enable     (~rst_n | in_beat | info1_reg[INFO_BEAT] | info2_reg[INFO_BEAT] | m_valid | ~erase_empty),
      .test_enable(1'b0),
      .gated_clk(data_clk)
  );

  // Marker records wait here while their bubble runs through the filters
  bmcd_ram_1r1w #(
      .DEPTH     (FIFO_DEPTH),
      .WIDTH     (MARKER_W),
      .OUTPUT_REG(1)
  ) marker_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (pop),
      .read_address (read_pointer_reg),
      .read_data    (marker_data),
      .write_enable (marker_push),
      .write_address(write_pointer_reg),
      .write_data   (marker_record)
  );

  wire pointer_clk;

  bmcd_clock_gate pointer_gate (
      .clk        (clk),
      .enable     (~rst_n | marker_push | pop),
      .test_enable(1'b0),
      .gated_clk  (pointer_clk)
  );

  always @(posedge pointer_clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {FIFO_W{1'b0}};
      read_pointer_reg  <= {FIFO_W{1'b0}};
    end else begin
      if (marker_push) begin
        write_pointer_reg <= write_pointer_reg + 1'b1;
      end
      if (pop) begin
        read_pointer_reg <= read_pointer_reg + 1'b1;
      end
    end
  end

  // Erasure-only markers wait for a cycle without a lane beat, and their
  // queue is clocked only when an entry enters or leaves.
  wire erase_clk;

  bmcd_clock_gate erase_gate (
      .clk        (clk),
      .enable     (~rst_n | erase_push | erase_send),
      .test_enable(1'b0),
      .gated_clk  (erase_clk)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  bmcd_fifo #(
      .WIDTH(MARKER_W),
      .DEPTH(ERASE_DEPTH)
  ) erase_fifo (
      .clk      (erase_clk),
      .rst_n    (rst_n),
      .push     (erase_push),
      .push_data(erase_record),
      .pop      (erase_send),
      .head     (erase_head),
      .empty    (erase_empty),
      .full     (),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Subtract the chain delay, borrowing from the frame number
  wire [ BMCD_RATE_W-1:0] rate1 = info1_reg[INFO_RATE_LSB+:BMCD_RATE_W];
  wire [ BMCD_TICK_W-1:0] raw_tick = info1_reg[INFO_TAG_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] raw_frame = info1_reg[INFO_TAG_LSB+BMCD_TICK_W+:BMCD_FRAME_W];
  reg  [ BMCD_TICK_W-1:0] delay;

  always @(*) begin
    case (rate1)
      BMCD_RATE_4096: delay = POST_CHAIN_DELAY0[BMCD_TICK_W-1:0];
      BMCD_RATE_2048: delay = POST_CHAIN_DELAY1[BMCD_TICK_W-1:0];
      default: delay = POST_CHAIN_DELAY2[BMCD_TICK_W-1:0];
    endcase
  end

  // A borrow takes the length of the frame before the raw tick's frame
  wire [BMCD_LENGTH_INDEX_W-1:0] previous_entry = raw_frame[BMCD_LENGTH_INDEX_W-1:0] - 1'b1;
  wire [BMCD_TICK_W-1:0] previous_length = frame_lengths[previous_entry*BMCD_TICK_W+:BMCD_TICK_W];
  wire [BMCD_TICK_W:0] difference = {1'b0, raw_tick} - {1'b0, delay};
  wire borrow = difference[BMCD_TICK_W];
  wire [BMCD_TICK_W-1:0] wrapped = difference[BMCD_TICK_W-1:0] + previous_length;

  always @(posedge data_clk) begin
    if (!rst_n) begin
      info1_reg <= {INFO_W{1'b0}};
      info2_reg <= {INFO_W{1'b0}};
    end else begin
      info1_reg <= in_beat ? in_info : {INFO_W{1'b0}};
      info2_reg <= info1_reg;
    end
  end

  always @(posedge data_clk) begin
    data1_reg <= in_data;
    data2_reg <= data1_reg;
    if (borrow) begin
      corrected_reg <= {raw_frame - 1'b1, wrapped};
    end else begin
      corrected_reg <= {raw_frame, difference[BMCD_TICK_W-1:0]};
    end
  end

  // Send samples of open slots and markers
  wire [BMCD_RATE_W-1:0] rate2 = info2_reg[INFO_RATE_LSB+:BMCD_RATE_W];
  wire is_marker = info2_reg[INFO_BEAT] & info2_reg[INFO_MARKER];
  wire is_sample = info2_reg[INFO_BEAT] & info2_reg[INFO_SAMPLE] & info2_reg[INFO_SEND];
  reg on_grid;

  always @(*) begin
    case (rate2)
      BMCD_RATE_4096: on_grid = corrected_reg[0] == 1'b0;
      BMCD_RATE_2048: on_grid = corrected_reg[1:0] == 2'd0;
      default: on_grid = corrected_reg[2:0] == 3'd0;
    endcase
  end

  assign erase_send = ~is_marker & ~is_sample & ~erase_empty;
  assign erase_idle = erase_empty;

  wire [MARKER_W-1:0] marker_source = erase_send ? erase_head : marker_data;
  wire [BMCD_DESC_W-1:0] marker_desc = marker_source[MARKER_DESC_LSB+:BMCD_DESC_W];
  wire [BMCD_TAG_W-1:0] marker_tag = {
    marker_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], marker_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };

  always @(posedge data_clk) begin
    if (!rst_n) begin
      m_valid  <= 1'b0;
      m_marker <= 1'b0;
    end else begin
      m_valid  <= is_marker | is_sample | erase_send;
      m_marker <= is_marker | erase_send;
    end
  end

  always @(posedge data_clk) begin
    m_slot <= erase_send ? {LANE[0], erase_head[BMCD_DESC_SLOT_LSB+:POST_LANE_SLOT_W]} :
        {LANE[0], info2_reg[INFO_SLOT_LSB+:POST_LANE_SLOT_W]};
    if (is_marker | erase_send) begin
      m_tag        <= marker_tag;
      m_rate       <= marker_source[MARKER_RATE_LSB+:BMCD_RATE_W];
      m_on_time    <= 1'b0;
      m_data       <= {POST_SAMPLE_W{1'b0}};
      m_saturated  <= 1'b0;
      m_coef_error <= 1'b0;
      m_desc       <= marker_desc;
    end else begin
      m_tag        <= corrected_reg;
      m_rate       <= rate2;
      m_on_time    <= on_grid;
      m_data       <= data2_reg;
      m_saturated  <= info2_reg[INFO_SATURATED];
      m_coef_error <= info2_reg[INFO_COEF_ERROR];
      m_desc       <= {BMCD_DESC_W{1'b0}};
    end
  end

endmodule
