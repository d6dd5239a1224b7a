// Descriptor intake

module bmcd_post_intake #(
    parameter integer MARKER_LEAD_DATA = 8,
    parameter integer BUILD_A          = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 71:0] frame_lengths,
    input  wire         desc_valid,
    input  wire [ 67:0] desc,
    input  wire         frame_relock,
    input  wire         unit_start,
    input  wire [  7:0] unit_frame,
    input  wire [ 14:0] unit_index,
    input  wire [ 63:0] slot_enable,
    output wire         term_req,
    output wire [ 11:0] term_index,
    input  wire [ 15:0] term_freq,
    input  wire         term_error,
    input  wire         lane0_read,
    input  wire [  4:0] lane0_slot,
    output wire [134:0] lane0_data,
    output wire [ 31:0] lane0_pending,
    output wire [ 51:0] lane0_times,
    input  wire         lane0_clear,
    input  wire [  4:0] lane0_clear_slot,
    input  wire         lane0_flush_done,
    input  wire         lane1_read,
    input  wire [  4:0] lane1_slot,
    output wire [134:0] lane1_data,
    output wire [ 31:0] lane1_pending,
    output wire [ 51:0] lane1_times,
    input  wire         lane1_clear,
    input  wire [  4:0] lane1_clear_slot,
    input  wire         lane1_flush_done,
    input  wire         lane0_queue_empty,
    input  wire         lane1_queue_empty,
    output wire         lane0_erase,
    output wire         lane1_erase,
    output wire [ 69:0] erase_record
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  localparam integer LATENCY = BMCD_TERM_LATENCY;
  localparam integer TIME_W = BMCD_TICK_W + 2;
  localparam integer STAGE_W = BMCD_DESC_W + BMCD_RATE_W + POST_UNIT_W + BMCD_FRAME_W + BMCD_TICK_W + BMCD_FRAME_W;
  localparam integer OFFSET_W = BMCD_LEN_W + 4;
  localparam integer TIME_PAIR_W = BMCD_FRAME_W + BMCD_TICK_W;

  // Ticks from the burst start back to its switch tick
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [TIME_W-1:0] switch_lead;
    input integer code;
    input integer lead;
    integer ticks;
    begin
      case (code)
        0: ticks = lead * 2 + POST_FILTER_DELAY0 - POST_PFB_DELAY;
        1: ticks = lead * 4 + POST_FILTER_DELAY1 - POST_PFB_DELAY;
        default: ticks = lead * 8 + POST_FILTER_DELAY2 - POST_PFB_DELAY;
      endcase
      switch_lead = ticks[TIME_W-1:0];
    end
  endfunction

  // Ticks from the burst start to its marker tick
  function signed [TIME_W-1:0] marker_offset;
    input integer code;
    input integer lead;
    integer ticks;
    begin
      case (code)
        0: ticks = POST_CHAIN_DELAY0 - lead * 2;
        1: ticks = POST_CHAIN_DELAY1 - lead * 4;
        default: ticks = POST_CHAIN_DELAY2 - lead * 8;
      endcase
      marker_offset = ticks[TIME_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Move a time into the frame it falls in
  // A borrow adds the length of the previous frame, a carry removes the
  // length of the burst's own frame.
  /* verilator lint_off UNUSEDSIGNAL */
  function [BMCD_FRAME_W+BMCD_TICK_W-1:0] wrap;
    input [BMCD_FRAME_W-1:0] base_frame;
    input signed [TIME_W-1:0] tick;
    input [BMCD_TICK_W-1:0] previous_ticks;
    input [BMCD_TICK_W-1:0] own_ticks;
    reg signed [TIME_W-1:0] previous;
    reg signed [TIME_W-1:0] own;
    reg signed [TIME_W-1:0] moved;
    begin
      previous = $signed({2'b00, previous_ticks});
      own = $signed({2'b00, own_ticks});
      if (tick < 0) begin
        moved = tick + previous;
        wrap  = {base_frame - 1'b1, moved[BMCD_TICK_W-1:0]};
      end else if (tick >= own) begin
        moved = tick - own;
        wrap  = {base_frame + 1'b1, moved[BMCD_TICK_W-1:0]};
      end else begin
        wrap = {base_frame, tick[BMCD_TICK_W-1:0]};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid1_reg;
  reg [BMCD_DESC_W-1:0] desc1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= desc_valid;
    end
  end

  // Clock the intake registers only for a descriptor
  wire desc_clk;

  bmcd_clock_gate desc_gate (
      .clk        (clk),
      .enable     (desc_valid),
      .test_enable(1'b0),
      .gated_clk  (desc_clk)
  );

  always @(posedge desc_clk) begin
    desc1_reg <= desc;
  end

  assign term_req   = valid1_reg;
  assign term_index = desc1_reg[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W];

  // Switch and marker times
  wire [BMCD_TYPE_W-1:0] burst_type = desc1_reg[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
  wire [BMCD_RATE_W-1:0] coded_rate = desc1_reg[BMCD_DESC_RATE_LSB+:BMCD_RATE_W];
  wire [BMCD_RATE_W-1:0] rate = (coded_rate == 2'd3) ? BMCD_RATE_1024 : coded_rate;
  wire data_burst = burst_type == BMCD_TYPE_DATA;
  wire [BMCD_FRAME_W-1:0] frame = desc1_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] start = desc1_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W];
  localparam signed [TIME_W-1:0] BACK_DATA0 = switch_lead(0, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] BACK_DATA1 = switch_lead(1, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] BACK_DATA2 = switch_lead(2, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] BACK_OTHER0 = switch_lead(0, 8);
  localparam signed [TIME_W-1:0] BACK_OTHER1 = switch_lead(1, 8);
  localparam signed [TIME_W-1:0] BACK_OTHER2 = switch_lead(2, 8);
  localparam signed [TIME_W-1:0] AHEAD_DATA0 = marker_offset(0, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] AHEAD_DATA1 = marker_offset(1, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] AHEAD_DATA2 = marker_offset(2, MARKER_LEAD_DATA);
  localparam signed [TIME_W-1:0] AHEAD_OTHER0 = marker_offset(0, 8);
  localparam signed [TIME_W-1:0] AHEAD_OTHER1 = marker_offset(1, 8);
  localparam signed [TIME_W-1:0] AHEAD_OTHER2 = marker_offset(2, 8);
  reg signed [TIME_W-1:0] back;
  reg signed [TIME_W-1:0] ahead;

  always @(*) begin
    case ({
      data_burst, rate
    })
      {
        1'b1, BMCD_RATE_4096
      } : begin
        back  = BACK_DATA0;
        ahead = AHEAD_DATA0;
      end
      {
        1'b1, BMCD_RATE_2048
      } : begin
        back  = BACK_DATA1;
        ahead = AHEAD_DATA1;
      end
      {
        1'b1, BMCD_RATE_1024
      } : begin
        back  = BACK_DATA2;
        ahead = AHEAD_DATA2;
      end
      {
        1'b0, BMCD_RATE_4096
      } : begin
        back  = BACK_OTHER0;
        ahead = AHEAD_OTHER0;
      end
      {
        1'b0, BMCD_RATE_2048
      } : begin
        back  = BACK_OTHER1;
        ahead = AHEAD_OTHER1;
      end
      default: begin
        back  = BACK_OTHER2;
        ahead = AHEAD_OTHER2;
      end
    endcase
  end

  // Look up the lengths of the burst's frame and the one before
  wire [BMCD_LENGTH_INDEX_W-1:0] own_entry = frame[BMCD_LENGTH_INDEX_W-1:0];
  wire [BMCD_LENGTH_INDEX_W-1:0] previous_entry = own_entry - 1'b1;
  wire [BMCD_TICK_W-1:0] own_length = frame_lengths[own_entry*BMCD_TICK_W+:BMCD_TICK_W];
  wire [BMCD_TICK_W-1:0] previous_length = frame_lengths[previous_entry*BMCD_TICK_W+:BMCD_TICK_W];

  wire signed [TIME_W-1:0] start_wide = $signed({2'b00, start});
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] switch_time = wrap(
      frame, start_wide - back, previous_length, own_length
  );
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] marker_time = wrap(
      frame, start_wide + ahead, previous_length, own_length
  );

  // The switch is kept as a unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_switch_tick = ^switch_time[2:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait for the frequency word
  reg [LATENCY:1] valid_pipe_reg;
  reg [STAGE_W-1:0] stage_pipe_reg[1:LATENCY];
  integer stage;
  wire stage_clk;

  bmcd_clock_gate stage_gate (
      .clk        (clk),
      .enable     (valid1_reg | (|valid_pipe_reg[LATENCY-1:1])),
      .test_enable(1'b0),
      .gated_clk  (stage_clk)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-1:1], valid1_reg};
    end
  end

  always @(posedge stage_clk) begin
    stage_pipe_reg[1] <= {marker_time, switch_time[BMCD_FRAME_W+BMCD_TICK_W-1:3], rate, desc1_reg};
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      stage_pipe_reg[stage] <= stage_pipe_reg[stage-1];
    end
  end

  // Word boundary ahead of the burst and release after its last output
  // A build A data burst starts with the preamble and unique word, which its
  // length does not count, so they are added before the release is timed.
  localparam integer HEADER_SYMBOLS = (BUILD_A != 0) ? 56 : 0;
  wire [BMCD_LEN_W-1:0] header_length = data_burst ? HEADER_SYMBOLS[BMCD_LEN_W-1:0] : {BMCD_LEN_W{1'b0}};
  wire [BMCD_LEN_W-1:0] length_less = desc1_reg[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] + header_length - 1'b1;
  localparam integer RELEASE_BASE0 = 1 + POST_CHAIN_DELAY0;
  localparam integer RELEASE_BASE1 = 2 + POST_CHAIN_DELAY1;
  localparam integer RELEASE_BASE2 = 4 + POST_CHAIN_DELAY2;
  localparam integer BOUNDARY0 = POST_PFB_DELAY - 1;
  localparam integer BOUNDARY1 = POST_PFB_DELAY - 2;
  localparam integer BOUNDARY2 = POST_PFB_DELAY - 4;
  reg [OFFSET_W-1:0] release_offset;
  reg signed [TIME_W-1:0] boundary_offset;

  always @(*) begin
    case (rate)
      BMCD_RATE_4096: begin
        release_offset  = {3'd0, length_less, 1'b0} + RELEASE_BASE0[OFFSET_W-1:0];
        boundary_offset = BOUNDARY0[TIME_W-1:0];
      end
      BMCD_RATE_2048: begin
        release_offset  = {2'd0, length_less, 2'b00} + RELEASE_BASE1[OFFSET_W-1:0];
        boundary_offset = BOUNDARY1[TIME_W-1:0];
      end
      default: begin
        release_offset  = {1'd0, length_less, 3'b000} + RELEASE_BASE2[OFFSET_W-1:0];
        boundary_offset = BOUNDARY2[TIME_W-1:0];
      end
    endcase
  end

  wire [TIME_PAIR_W-1:0] boundary_time = wrap(
      frame, start_wide + boundary_offset, previous_length, own_length
  );
  reg [OFFSET_W-1:0] release_offset1_reg;
  reg [TIMES_W-1:0] times_pipe_reg[2:LATENCY];
  reg [TIME_PAIR_W-1:0] boundary1_reg;

  // Add the release offset one stage later
  wire [BMCD_FRAME_W-1:0] frame_stage1 = stage_pipe_reg[1][BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] start_stage1 = stage_pipe_reg[1][BMCD_DESC_START_LSB+:BMCD_TICK_W];
  wire signed [TIME_W-1:0] release_wide = $signed(
      {2'b00, start_stage1}
  ) + $signed(
      {{(TIME_W - OFFSET_W) {1'b0}}, release_offset1_reg}
  );
  wire [BMCD_LENGTH_INDEX_W-1:0] stage1_entry = frame_stage1[BMCD_LENGTH_INDEX_W-1:0];
  wire [BMCD_TICK_W-1:0] stage1_length = frame_lengths[stage1_entry*BMCD_TICK_W+:BMCD_TICK_W];
  wire [TIME_PAIR_W-1:0] release_time = wrap(
      frame_stage1, release_wide, stage1_length, stage1_length
  );
  integer time_stage;

  always @(posedge stage_clk) begin
    release_offset1_reg <= release_offset;
    boundary1_reg <= boundary_time;
    times_pipe_reg[2] <= {release_time, boundary1_reg};
    for (time_stage = 3; time_stage <= LATENCY; time_stage = time_stage + 1) begin
      times_pipe_reg[time_stage] <= times_pipe_reg[time_stage-1];
    end
  end

  // Mark descriptors still on their way in at a re-lock
  // The lanes mark their flushes from the pending bits in the re-lock cycle, so
  // a descriptor received before it but stored later becomes an erasure here.
  reg [LATENCY:1] relock_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      relock_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      relock_pipe_reg <= {relock_pipe_reg[LATENCY-1:1], 1'b0} | {LATENCY{frame_relock}};
    end
  end

  // Store the record for the slot's lane
  wire write = valid_pipe_reg[LATENCY];
  wire [STAGE_W-1:0] staged = stage_pipe_reg[LATENCY];
  wire in_flight = relock_pipe_reg[LATENCY] | frame_relock;
  reg [BMCD_DESC_W-1:0] stored_desc;

  always @(*) begin
    stored_desc = staged[BMCD_DESC_W-1:0];
    stored_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = stored_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |
        term_error;
    if (in_flight) begin
      stored_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      stored_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE]  = 1'b1;
    end
  end

  wire [BMCD_SLOT_W-1:0] write_slot = stored_desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
  wire erase_only = stored_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE];
  wire store = write & ~erase_only;

  wire [TIMES_W-1:0] times_record = times_pipe_reg[LATENCY];
  wire [NEXT_W-1:0] record = {
    staged[STAGE_W-1:BMCD_DESC_W+BMCD_RATE_W],
    term_freq,
    staged[BMCD_DESC_W+:BMCD_RATE_W],
    stored_desc
  };

  bmcd_ram_1r1w #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (NEXT_W),
      .OUTPUT_REG(1)
  ) lane0_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (lane0_read),
      .read_address (lane0_slot),
      .read_data    (lane0_data),
      .write_enable (store & ~write_slot[5]),
      .write_address(write_slot[4:0]),
      .write_data   (record)
  );

  bmcd_ram_1r1w #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (TIMES_W),
      .OUTPUT_REG(1)
  ) lane0_times_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (lane0_read),
      .read_address (lane0_slot),
      .read_data    (lane0_times),
      .write_enable (store & ~write_slot[5]),
      .write_address(write_slot[4:0]),
      .write_data   (times_record)
  );

  bmcd_ram_1r1w #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (NEXT_W),
      .OUTPUT_REG(1)
  ) lane1_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (lane1_read),
      .read_address (lane1_slot),
      .read_data    (lane1_data),
      .write_enable (store & write_slot[5]),
      .write_address(write_slot[4:0]),
      .write_data   (record)
  );

  bmcd_ram_1r1w #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (TIMES_W),
      .OUTPUT_REG(1)
  ) lane1_times_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (lane1_read),
      .read_address (lane1_slot),
      .read_data    (lane1_times),
      .write_enable (store & write_slot[5]),
      .write_address(write_slot[4:0]),
      .write_data   (times_record)
  );

  // Track stores that land between a lane's read and its clear
  // A descriptor stored after the read was not seen by the lane, so the
  // clear that follows must leave its pending bit alone.
  reg [4:0] lane0_read_slot_reg;
  reg [4:0] lane1_read_slot_reg;
  reg lane0_read_reg;
  reg lane1_read_reg;
  reg lane0_dirty_reg;
  reg lane1_dirty_reg;
  wire lane0_hit = store & ~write_slot[5];
  wire lane1_hit = store & write_slot[5];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane0_read_reg <= 1'b0;
      lane1_read_reg <= 1'b0;
      lane0_dirty_reg <= 1'b0;
      lane1_dirty_reg <= 1'b0;
      lane0_read_slot_reg <= 5'd0;
      lane1_read_slot_reg <= 5'd0;
    end else begin
      lane0_read_reg <= lane0_read;
      lane1_read_reg <= lane1_read;
      if (lane0_read) begin
        lane0_read_slot_reg <= lane0_slot;
        lane0_dirty_reg <= lane0_hit & (write_slot[4:0] == lane0_slot);
      end else if (lane0_read_reg) begin
        lane0_dirty_reg <= lane0_dirty_reg | (lane0_hit & (write_slot[4:0] == lane0_read_slot_reg));
      end
      if (lane1_read) begin
        lane1_read_slot_reg <= lane1_slot;
        lane1_dirty_reg <= lane1_hit & (write_slot[4:0] == lane1_slot);
      end else if (lane1_read_reg) begin
        lane1_dirty_reg <= lane1_dirty_reg | (lane1_hit & (write_slot[4:0] == lane1_read_slot_reg));
      end
    end
  end

  // Erasures, replaced and expired descriptors for the lane queues
  reg [BMCD_SLOTS-1:0] pending_reg;
  wire expire;
  wire [BMCD_SLOT_W-1:0] expire_slot;

  bmcd_post_erasure erasure (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (write),
      .write_slot       (write_slot),
      .write_erase      (erase_only),
      .write_desc       (stored_desc),
      .pending          (pending_reg),
      .frame_relock     (frame_relock),
      .unit_start       (unit_start),
      .unit_frame       (unit_frame),
      .unit_index       (unit_index),
      .slot_enable      (slot_enable),
      .lane0_read       (lane0_read),
      .lane0_slot       (lane0_slot),
      .lane1_read       (lane1_read),
      .lane1_slot       (lane1_slot),
      .lane0_clear      (lane0_clear),
      .lane0_clear_slot (lane0_clear_slot),
      .lane0_flush_done (lane0_flush_done),
      .lane1_clear      (lane1_clear),
      .lane1_clear_slot (lane1_clear_slot),
      .lane1_flush_done (lane1_flush_done),
      .lane0_queue_empty(lane0_queue_empty),
      .lane1_queue_empty(lane1_queue_empty),
      .expire           (expire),
      .expire_slot      (expire_slot),
      .lane0_erase      (lane0_erase),
      .lane1_erase      (lane1_erase),
      .erase_record     (erase_record)
  );

  // Pending bits, a new descriptor wins over a clear or an expiry
  wire pending_clk;

  bmcd_clock_gate pending_gate (
      .clk        (clk),
      .enable     (~rst_n | lane0_clear | lane1_clear | expire | store),
      .test_enable(1'b0),
      .gated_clk  (pending_clk)
  );

  always @(posedge pending_clk) begin
    if (!rst_n) begin
      pending_reg <= {BMCD_SLOTS{1'b0}};
    end else begin
      if (lane0_clear & ~lane0_dirty_reg) begin
        pending_reg[{1'b0, lane0_clear_slot}] <= 1'b0;
      end
      if (lane1_clear & ~lane1_dirty_reg) begin
        pending_reg[{1'b1, lane1_clear_slot}] <= 1'b0;
      end
      if (expire) begin
        pending_reg[expire_slot] <= 1'b0;
      end
      if (store) begin
        pending_reg[write_slot] <= 1'b1;
      end
    end
  end

  assign lane0_pending = pending_reg[31:0];
  assign lane1_pending = pending_reg[63:32];

endmodule
