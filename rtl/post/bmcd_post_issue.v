// Lane block schedule

module bmcd_post_issue (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         unit_start,
    input  wire         unit_buffer,
    input  wire [  7:0] unit_frame,
    input  wire [ 14:0] unit_index,
    input  wire [ 31:0] unit_enable,
    input  wire         frame_relock,
    input  wire [ 15:0] tick_written,
    input  wire [415:0] tick_tag,
    input  wire [ 15:0] tick_saturated,
    input  wire [ 15:0] tick_coef_error,
    output wire         ct_read,
    output wire         ct_buffer,
    output wire [  7:0] ct_address,
    output wire         next_read,
    output wire [  4:0] next_slot,
    input  wire [134:0] next_data,
    input  wire [ 51:0] next_times,
    input  wire [ 31:0] next_pending,
    output wire         next_clear,
    output wire [  4:0] next_clear_slot,
    output wire         flush_done,
    input  wire         phase_turn,
    output wire         phase_request,
    output wire [  4:0] phase_slot,
    input  wire [ 15:0] phase_word,
    output wire [ 40:0] beat_info,
    output wire [ 15:0] beat_phase,
    output wire         beat_word,
    output wire [ 15:0] beat_freq,
    output wire         marker_push,
    output wire [ 69:0] marker_record
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  localparam integer SLOT_W = POST_LANE_SLOT_W;
  localparam integer ORDER_MASK_W = POST_LANE_SLOTS;

  `include "bmcd_order.vh"

  // Unit state
  reg active_reg;
  reg buffer_reg;
  reg [BMCD_FRAME_W-1:0] frame_reg;
  reg [POST_UNIT_W-1:0] index_reg;
  reg [POST_LANE_SLOTS-1:0] remaining_reg;
  reg [POST_LANE_SLOTS-1:0] open_reg;
  reg held_reg;
  reg held_buffer_reg;
  reg [BMCD_FRAME_W-1:0] held_frame_reg;
  reg [POST_UNIT_W-1:0] held_index_reg;
  reg [POST_LANE_SLOTS-1:0] held_enable_reg;
  reg [POST_LANE_SLOTS-1:0] enable_reg;
  reg [POST_LANE_SLOTS-1:0] flush_reg;
  reg [POST_LANE_SLOTS-1:0] owed_reg;

  // Prefetch state
  reg fetch1_reg;
  reg fetch2_reg;
  reg [SLOT_W-1:0] fetch1_slot_reg;
  reg [SLOT_W-1:0] fetch2_slot_reg;
  reg pending1_reg;
  reg pending2_reg;
  reg control_valid1_reg;
  reg control_valid2_reg;
  reg flush1_reg;
  reg flush2_reg;
  reg erase1_reg;
  reg erase2_reg;
  reg [POST_LANE_SLOTS-1:0] control_valid_reg;
  reg phase_need_reg;
  reg phase_wait_reg;
  reg phase_ready_reg;

  // Prepared block
  reg prep_valid_reg;
  reg prep_write_reg;
  reg [SLOT_W-1:0] prep_slot_reg;
  reg [BMCD_RATE_W-1:0] prep_rate_reg;
  reg prep_word_take_reg;
  reg [2:0] prep_word_tick_reg;
  reg [BMCD_FREQ_W-1:0] prep_freq_reg;
  reg prep_close_reg;
  reg [WORD_W-1:0] prep_word_reg;
  reg [15:0] prep_phase_reg;
  reg prep_marker_reg;
  reg prep_markers_only_reg;
  reg [2:0] prep_marker_tick_reg;
  reg [MARKER_W-1:0] prep_marker_record_reg;
  reg prep_second_reg;
  reg [MARKER_W-1:0] prep_second_record_reg;
  reg [CONTROL_W-1:0] prep_control_reg;

  // Block being issued
  reg block_valid_reg;
  reg [SLOT_W-1:0] block_slot_reg;
  reg [BMCD_RATE_W-1:0] block_rate_reg;
  reg block_word_take_reg;
  reg [2:0] block_word_tick_reg;
  reg [BMCD_FREQ_W-1:0] block_freq_reg;
  reg [15:0] block_phase_reg;
  reg block_marker_reg;
  reg block_markers_only_reg;
  reg [2:0] block_marker_tick_reg;
  reg [MARKER_W-1:0] block_marker_record_reg;
  reg block_second_reg;
  reg [MARKER_W-1:0] block_second_record_reg;
  reg block_open_reg;
  reg block_started_reg;
  reg block_marker_done_reg;
  reg block_second_done_reg;
  reg [2:0] tick_reg;

  wire [CONTROL_W-1:0] control_data;
  wire [WORD_W-1:0] word_data;
  wire fetch_start;
  wire [SLOT_W-1:0] fetch_slot;
  wire block_take;
  wire block_end;
  wire emit_marker;
  wire emit_first;
  wire emit_second;
  wire finished;
  wire take_new;
  wire take_held;

  // Start a unit, or hold it while the previous one is still running
  assign finished = active_reg & (remaining_reg == {POST_LANE_SLOTS{1'b0}}) & ~fetch1_reg & ~fetch2_reg &
      ~prep_valid_reg & ~block_valid_reg & ~fetch_start;
  assign take_new = unit_start & (~active_reg | finished);
  assign take_held = held_reg & ~unit_start & (~active_reg | finished);

  // Clock the unit state only while the lane has a unit to take or to run
  wire unit_clk;

  bmcd_clock_gate unit_gate (
      .clk        (clk),
      .enable     (~rst_n | unit_start | take_held | finished | fetch_start),
      .test_enable(1'b0),
      .gated_clk  (unit_clk)
  );

  always @(posedge unit_clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      buffer_reg      <= 1'b0;
      frame_reg       <= {BMCD_FRAME_W{1'b0}};
      index_reg       <= {POST_UNIT_W{1'b0}};
      remaining_reg   <= {POST_LANE_SLOTS{1'b0}};
      held_reg        <= 1'b0;
      held_buffer_reg <= 1'b0;
      held_frame_reg  <= {BMCD_FRAME_W{1'b0}};
      held_index_reg  <= {POST_UNIT_W{1'b0}};
      held_enable_reg <= {POST_LANE_SLOTS{1'b0}};
      enable_reg      <= {POST_LANE_SLOTS{1'b0}};
    end else begin
      if (take_new) begin
        active_reg    <= 1'b1;
        buffer_reg    <= unit_buffer;
        frame_reg     <= unit_frame;
        index_reg     <= unit_index;
        remaining_reg <= unit_enable | flush_reg | owed_reg;
        enable_reg    <= unit_enable;
        held_reg      <= 1'b0;
      end else if (take_held) begin
        active_reg    <= 1'b1;
        buffer_reg    <= held_buffer_reg;
        frame_reg     <= held_frame_reg;
        index_reg     <= held_index_reg;
        remaining_reg <= held_enable_reg | flush_reg | owed_reg;
        enable_reg    <= held_enable_reg;
        held_reg      <= 1'b0;
      end else begin
        if (finished) begin
          active_reg <= 1'b0;
        end
        if (unit_start) begin
          held_reg        <= 1'b1;
          held_buffer_reg <= unit_buffer;
          held_frame_reg  <= unit_frame;
          held_index_reg  <= unit_index;
          held_enable_reg <= unit_enable;
        end
        if (fetch_start) begin
          remaining_reg[fetch_slot] <= 1'b0;
        end
      end
    end
  end

  // Prefetch the next enabled slot
  assign fetch_slot = lowest_index(remaining_reg);
  assign fetch_start = active_reg & (remaining_reg != {POST_LANE_SLOTS{1'b0}}) & ~fetch1_reg & ~fetch2_reg &
      ~prep_valid_reg & ~prep_write_reg;

  // An erase block reads no next descriptor, so the expiry checks never count it as a read
  wire erase_fetch = ~enable_reg[fetch_slot] & ~flush_reg[fetch_slot];

  assign next_read = fetch_start & ~erase_fetch;
  assign next_slot = fetch_slot;

  wire fetch_clk;

  bmcd_clock_gate fetch_gate (
      .clk        (clk),
      .enable     (~rst_n | fetch_start | fetch1_reg | fetch2_reg),
      .test_enable(1'b0),
      .gated_clk  (fetch_clk)
  );

  always @(posedge fetch_clk) begin
    if (!rst_n) begin
      fetch1_reg         <= 1'b0;
      fetch2_reg         <= 1'b0;
      fetch1_slot_reg    <= {SLOT_W{1'b0}};
      fetch2_slot_reg    <= {SLOT_W{1'b0}};
      pending1_reg       <= 1'b0;
      pending2_reg       <= 1'b0;
      control_valid1_reg <= 1'b0;
      control_valid2_reg <= 1'b0;
      flush1_reg         <= 1'b0;
      flush2_reg         <= 1'b0;
      erase1_reg         <= 1'b0;
      erase2_reg         <= 1'b0;
    end else begin
      fetch1_reg         <= fetch_start;
      fetch2_reg         <= fetch1_reg;
      fetch1_slot_reg    <= fetch_slot;
      fetch2_slot_reg    <= fetch1_slot_reg;
      pending1_reg       <= next_pending[fetch_slot];
      pending2_reg       <= pending1_reg;
      control_valid1_reg <= control_valid_reg[fetch_slot];
      control_valid2_reg <= control_valid1_reg;
      flush1_reg         <= flush_reg[fetch_slot];
      flush2_reg         <= flush1_reg;
      erase1_reg         <= erase_fetch;
      erase2_reg         <= erase1_reg;
    end
  end

  // Phase word lookup on this lane's turn
  wire phase_clk;

  bmcd_clock_gate phase_gate (
      .clk        (clk),
      .enable     (~rst_n | fetch_start | phase_request | phase_wait_reg),
      .test_enable(1'b0),
      .gated_clk  (phase_clk)
  );

  always @(posedge phase_clk) begin
    if (!rst_n) begin
      phase_need_reg  <= 1'b0;
      phase_wait_reg  <= 1'b0;
      phase_ready_reg <= 1'b0;
      prep_phase_reg  <= 16'd0;
    end else begin
      if (fetch_start) begin
        phase_need_reg  <= 1'b1;
        phase_ready_reg <= 1'b0;
      end else if (phase_request) begin
        phase_need_reg <= 1'b0;
      end
      phase_wait_reg <= phase_request;
      if (phase_wait_reg) begin
        prep_phase_reg  <= phase_word;
        phase_ready_reg <= 1'b1;
      end
    end
  end

  assign phase_request = phase_need_reg & phase_turn;
  assign phase_slot = phase_need_reg ? (fetch2_reg ? fetch2_slot_reg : fetch1_slot_reg) : prep_slot_reg;

  // Control context, one read and one write per block
  bmcd_ram_sp #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (CONTROL_W),
      .OUTPUT_REG(1)
  ) control_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (fetch_start | prep_write_reg),
      .write     (prep_write_reg),
      .address   (prep_write_reg ? prep_slot_reg : fetch_slot),
      .write_data(prep_control_reg),
      .read_data (control_data)
  );

  bmcd_ram_sp #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (WORD_W),
      .OUTPUT_REG(1)
  ) word_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (fetch_start | prep_write_reg),
      .write     (prep_write_reg),
      .address   (prep_write_reg ? prep_slot_reg : fetch_slot),
      .write_data(prep_word_reg),
      .read_data (word_data)
  );

  wire control_valid_clk;

  bmcd_clock_gate control_valid_gate (
      .clk        (clk),
      .enable     (~rst_n | prep_write_reg),
      .test_enable(1'b0),
      .gated_clk  (control_valid_clk)
  );

  always @(posedge control_valid_clk) begin
    if (!rst_n) begin
      control_valid_reg <= {POST_LANE_SLOTS{1'b0}};
      owed_reg          <= {POST_LANE_SLOTS{1'b0}};
    end else if (prep_write_reg) begin
      control_valid_reg[prep_slot_reg] <= 1'b1;
      owed_reg[prep_slot_reg]          <= prep_control_reg[CONTROL_PENDING];
    end
  end

  // Decide switch and marker for the block
  // A pending descriptor waits while the current burst still owes its marker
  // or the slot still owes a frequency word, so neither is ever overwritten.
  wire [CONTROL_W-1:0] control = control_valid2_reg ? control_data : {CONTROL_W{1'b0}};
  wire [WORD_W-1:0] word_context = control_valid2_reg ? word_data : {WORD_W{1'b0}};
  wire word_pending = word_context[WORD_PENDING];
  wire switch_due = pending2_reg & ~control[CONTROL_PENDING] & ~word_pending & not_before(
      frame_reg,
      index_reg,
      next_data[NEXT_SWITCH_FRAME_LSB+:BMCD_FRAME_W],
      next_data[NEXT_SWITCH_UNIT_LSB+:POST_UNIT_W]
  );
  wire switch_now = switch_due & ~flush2_reg & ~erase2_reg;

  // Flush after a re-lock, the current descriptor first and then the next one
  // Both leave in the same flush block. A second pass would come a unit later,
  // after plan may already have replaced the pending descriptor with a new one.
  wire [BMCD_DESC_W-1:0] control_desc = control[CONTROL_DESC_LSB+:BMCD_DESC_W];
  wire [BMCD_DESC_W-1:0] waiting_desc = next_data[NEXT_DESC_LSB+:BMCD_DESC_W];
  wire control_held = control_desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] != BMCD_TYPE_EMPTY;
  wire flush_current = flush2_reg & control_held;
  wire flush_next = flush2_reg & ~control_held & pending2_reg;
  wire flush_both = flush_current & pending2_reg;
  wire flush_erase = flush_next | control[CONTROL_PENDING];
  reg [BMCD_DESC_W-1:0] flush_desc;
  reg [BMCD_DESC_W-1:0] erase_desc;

  always @(*) begin
    flush_desc = flush_current ? control_desc : waiting_desc;
    flush_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    flush_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = flush_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] |
        flush_erase;
    erase_desc = waiting_desc;
    erase_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    erase_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
  end

  wire [BMCD_RATE_W-1:0] flush_rate = flush_current ? control[CONTROL_RATE_LSB+:BMCD_RATE_W] :
      next_data[NEXT_RATE_LSB+:BMCD_RATE_W];

  // Erase an unopened burst once its slot is left out at or after its start
  wire erase_now = erase2_reg & control[CONTROL_PENDING] & not_before(
      frame_reg,
      index_reg,
      control_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
      control_desc[BMCD_DESC_START_LSB+3+:POST_UNIT_W]
  );
  reg [BMCD_DESC_W-1:0] unopened_desc;

  always @(*) begin
    unopened_desc = control_desc;
    unopened_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
  end

  wire [BMCD_DESC_W-1:0] current_desc = switch_now ? next_data[NEXT_DESC_LSB+:BMCD_DESC_W] :
      control[CONTROL_DESC_LSB+:BMCD_DESC_W];
  wire [BMCD_RATE_W-1:0] current_rate = switch_now ? next_data[NEXT_RATE_LSB+:BMCD_RATE_W] :
      control[CONTROL_RATE_LSB+:BMCD_RATE_W];
  wire marker_pending = switch_now | control[CONTROL_PENDING];
  wire [BMCD_TICK_W-1:0] marker_tick = switch_now ? next_data[NEXT_MARKER_TICK_LSB+:BMCD_TICK_W] :
      control[CONTROL_MARKER_TICK_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] marker_frame = switch_now ? next_data[NEXT_MARKER_FRAME_LSB+:BMCD_FRAME_W] :
      control[CONTROL_MARKER_FRAME_LSB+:BMCD_FRAME_W];
  wire [POST_UNIT_W-1:0] marker_unit = marker_tick[BMCD_TICK_W-1:3];
  wire marker_now = marker_pending & not_before(frame_reg, index_reg, marker_frame, marker_unit);
  wire marker_here = (marker_frame == frame_reg) & (marker_unit == index_reg);

  // Frequency word of a pending switch
  wire [BMCD_FRAME_W-1:0] word_frame = word_context[WORD_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] word_tick = word_context[WORD_TICK_LSB+:BMCD_TICK_W];
  wire word_due = word_pending & not_before(
      frame_reg, index_reg, word_frame, word_tick[BMCD_TICK_W-1:3]
  );
  wire word_here = (word_frame == frame_reg) & (word_tick[BMCD_TICK_W-1:3] == index_reg);

  // New word at the earlier of the boundary and the old burst's release
  wire [BMCD_FRAME_W-1:0] boundary_frame = next_times[TIMES_BOUNDARY_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] boundary_tick = next_times[TIMES_BOUNDARY_TICK_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] release_frame = word_context[WORD_RELEASE_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] release_tick = word_context[WORD_RELEASE_TICK_LSB+:BMCD_TICK_W];
  wire boundary_passed = ~not_before(
      boundary_frame, boundary_tick[BMCD_TICK_W-1:3], frame_reg, index_reg
  );
  wire release_passed = ~not_before(
      release_frame, release_tick[BMCD_TICK_W-1:3], frame_reg, index_reg
  );
  wire release_first = ~tick_not_before(release_frame, release_tick, boundary_frame, boundary_tick);
  wire word_at_once = ~control_held | boundary_passed | release_passed;
  wire [BMCD_FREQ_W-1:0] next_freq = next_data[NEXT_FREQ_LSB+:BMCD_FREQ_W];
  wire rate_change = current_rate != control[CONTROL_RATE_LSB+:BMCD_RATE_W];
  reg [WORD_W-1:0] word_update;

  always @(*) begin
    word_update = word_context;
    if (flush2_reg | erase_now) begin
      word_update[WORD_PENDING] = 1'b0;
      word_update[WORD_RELEASE_TICK_LSB+:BMCD_TICK_W] = {BMCD_TICK_W{1'b0}};
      word_update[WORD_RELEASE_FRAME_LSB+:BMCD_FRAME_W] = {BMCD_FRAME_W{1'b0}};
    end else if (switch_now) begin
      word_update[WORD_PENDING] = ~word_at_once;
      word_update[WORD_FREQ_LSB+:BMCD_FREQ_W] = next_freq;
      word_update[WORD_TICK_LSB+:BMCD_TICK_W] = release_first ? release_tick : boundary_tick;
      word_update[WORD_FRAME_LSB+:BMCD_FRAME_W] = release_first ? release_frame : boundary_frame;
      word_update[WORD_RELEASE_TICK_LSB+:BMCD_TICK_W] = next_times[TIMES_RELEASE_TICK_LSB+:BMCD_TICK_W];
      word_update[WORD_RELEASE_FRAME_LSB+:BMCD_FRAME_W] = next_times[TIMES_RELEASE_FRAME_LSB+:BMCD_FRAME_W];
    end else if (word_due & ~erase2_reg) begin
      word_update[WORD_PENDING] = 1'b0;
    end
  end

  // Clock the prepared block only when a decision lands or the block leaves
  wire prep_state_clk;
  wire prep_clk;

  bmcd_clock_gate prep_state_gate (
      .clk        (clk),
      .enable     (~rst_n | fetch2_reg | prep_write_reg | block_take),
      .test_enable(1'b0),
      .gated_clk  (prep_state_clk)
  );

  bmcd_clock_gate prep_gate (
      .clk        (clk),
      .enable     (fetch2_reg),
      .test_enable(1'b0),
      .gated_clk  (prep_clk)
  );

  always @(posedge prep_state_clk) begin
    if (!rst_n) begin
      prep_valid_reg <= 1'b0;
      prep_write_reg <= 1'b0;
      prep_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      prep_write_reg <= fetch2_reg;
      if (fetch2_reg) begin
        prep_valid_reg <= 1'b1;
        prep_slot_reg  <= fetch2_slot_reg;
      end else if (block_take) begin
        prep_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge prep_clk) begin
    prep_rate_reg <= current_rate;
    prep_word_reg <= word_update;
    prep_close_reg <= switch_now & rate_change;
    prep_markers_only_reg <= flush2_reg | erase2_reg;
    if (switch_now) begin
      prep_word_take_reg <= word_at_once;
      prep_word_tick_reg <= 3'd0;
      prep_freq_reg <= next_freq;
    end else begin
      prep_word_take_reg <= word_due & ~flush2_reg & ~erase2_reg;
      prep_word_tick_reg <= word_here ? word_tick[2:0] : 3'd0;
      prep_freq_reg <= word_context[WORD_FREQ_LSB+:BMCD_FREQ_W];
    end
    prep_second_reg <= flush_both;
    prep_second_record_reg <= {next_data[NEXT_RATE_LSB+:BMCD_RATE_W], erase_desc};
    if (flush2_reg) begin
      prep_marker_reg <= flush_current | flush_next;
      prep_marker_tick_reg <= 3'd0;
      prep_marker_record_reg <= {flush_rate, flush_desc};
      prep_control_reg <= {marker_frame, marker_tick, 1'b0, current_rate, {BMCD_DESC_W{1'b0}}};
    end else if (erase2_reg) begin
      prep_marker_reg <= erase_now;
      prep_marker_tick_reg <= 3'd0;
      prep_marker_record_reg <= {current_rate, unopened_desc};
      prep_control_reg <= erase_now ?
          {marker_frame, marker_tick, 1'b0, current_rate, {BMCD_DESC_W{1'b0}}} : control;
    end else begin
      prep_marker_reg <= marker_now;
      prep_marker_tick_reg <= marker_here ? marker_tick[2:0] : 3'd0;
      prep_marker_record_reg <= {current_rate, current_desc};
      prep_control_reg <= {
        marker_frame, marker_tick, marker_pending & ~marker_now, current_rate, current_desc
      };
    end
  end

  // Slots left to flush
  wire flush_clk;

  bmcd_clock_gate flush_gate (
      .clk        (clk),
      .enable     (~rst_n | frame_relock | fetch2_reg),
      .test_enable(1'b0),
      .gated_clk  (flush_clk)
  );

  always @(posedge flush_clk) begin
    if (!rst_n) begin
      flush_reg <= {POST_LANE_SLOTS{1'b0}};
    end else if (frame_relock) begin
      flush_reg <= flush_reg | control_valid_reg | next_pending;
    end else if (fetch2_reg & flush2_reg) begin
      flush_reg[fetch2_slot_reg] <= 1'b0;
    end
  end

  assign next_clear = fetch2_reg & (switch_now | flush_next | flush_both);
  assign next_clear_slot = fetch2_slot_reg;
  assign flush_done = fetch2_reg & flush2_reg;

  // Issue beats, one block after another
  assign emit_first = block_marker_reg & ~block_marker_done_reg & (tick_reg == block_marker_tick_reg);
  assign emit_second = block_second_reg & block_marker_done_reg & ~block_second_done_reg;
  assign emit_marker = block_valid_reg & (emit_first | emit_second);
  assign block_end = block_valid_reg & ~emit_marker & ((tick_reg == 3'd7) | block_markers_only_reg);
  assign block_take = prep_valid_reg & ~prep_write_reg & phase_ready_reg & (~block_valid_reg | block_end);

  // Clock the block registers only while a block is taken or issued
  wire block_state_clk;
  wire block_clk;

  bmcd_clock_gate block_state_gate (
      .clk        (clk),
      .enable     (~rst_n | block_take | block_valid_reg | take_new | take_held),
      .test_enable(1'b0),
      .gated_clk  (block_state_clk)
  );

  bmcd_clock_gate block_gate (
      .clk        (clk),
      .enable     (block_take),
      .test_enable(1'b0),
      .gated_clk  (block_clk)
  );

  always @(posedge block_state_clk) begin
    if (!rst_n) begin
      block_valid_reg       <= 1'b0;
      block_started_reg     <= 1'b0;
      block_marker_done_reg <= 1'b0;
      block_second_done_reg <= 1'b0;
      tick_reg              <= 3'd0;
      open_reg              <= {POST_LANE_SLOTS{1'b0}};
    end else begin
      if (block_take) begin
        block_valid_reg       <= 1'b1;
        block_started_reg     <= 1'b0;
        block_marker_done_reg <= 1'b0;
        block_second_done_reg <= 1'b0;
        tick_reg              <= 3'd0;
      end else if (block_end) begin
        block_valid_reg <= 1'b0;
      end else if (block_valid_reg) begin
        block_started_reg <= 1'b1;
        if (emit_marker) begin
          block_marker_done_reg <= 1'b1;
          block_second_done_reg <= block_marker_done_reg;
        end else begin
          tick_reg <= tick_reg + 3'd1;
        end
      end
      if (take_new) begin
        open_reg <= open_reg & unit_enable;
      end else if (take_held) begin
        open_reg <= open_reg & held_enable_reg;
      end else if (block_take & (prep_markers_only_reg | prep_close_reg)) begin
        open_reg[prep_slot_reg] <= 1'b0;
      end else if (emit_marker & ~block_markers_only_reg) begin
        open_reg[block_slot_reg] <= 1'b1;
      end
    end
  end

  always @(posedge block_clk) begin
    block_slot_reg          <= prep_slot_reg;
    block_rate_reg          <= prep_rate_reg;
    block_word_take_reg     <= prep_word_take_reg;
    block_word_tick_reg     <= prep_word_tick_reg;
    block_freq_reg          <= prep_freq_reg;
    block_phase_reg         <= prep_phase_reg;
    block_marker_reg        <= prep_marker_reg;
    block_markers_only_reg  <= prep_markers_only_reg;
    block_marker_tick_reg   <= prep_marker_tick_reg;
    block_marker_record_reg <= prep_marker_record_reg;
    block_second_reg        <= prep_second_reg;
    block_second_record_reg <= prep_second_record_reg;
    block_open_reg          <= open_reg[prep_slot_reg] & ~prep_markers_only_reg & ~prep_close_reg;
  end

  // Beat information, two cycles behind the corner-turn read
  wire [3:0] tick_slot = {buffer_reg, tick_reg};
  reg [INFO_W-1:0] beat;

  always @(*) begin
    beat = {INFO_W{1'b0}};
    if (block_valid_reg) begin
      beat[INFO_BEAT] = 1'b1;
      beat[INFO_SAMPLE] = ~emit_marker & ~block_markers_only_reg & tick_written[tick_slot];
      beat[INFO_FIRST] = ~block_started_reg;
      beat[INFO_LAST] = block_end;
      beat[INFO_MARKER] = emit_marker;
      beat[INFO_SEND] = ~block_markers_only_reg & (block_open_reg | block_marker_done_reg);
      beat[INFO_SATURATED] = tick_saturated[tick_slot];
      beat[INFO_COEF_ERROR] = tick_coef_error[tick_slot];
      beat[INFO_RATE_LSB+:BMCD_RATE_W] = block_rate_reg;
      beat[INFO_SLOT_LSB+:SLOT_W] = block_slot_reg;
      beat[INFO_TAG_LSB+:BMCD_TAG_W] = tick_tag[tick_slot*BMCD_TAG_W+:BMCD_TAG_W];
    end
  end

  reg [INFO_W-1:0] beat1_reg;
  reg [INFO_W-1:0] beat2_reg;
  reg [32:0] settings1_reg;
  reg [32:0] settings2_reg;
  wire word_now = block_word_take_reg & (tick_reg >= block_word_tick_reg);
  wire beat_clk;

  // Clock the beat pipeline only while a block is issued
  bmcd_clock_gate beat_gate (
      .clk        (clk),
      .enable     (~rst_n | block_valid_reg | beat1_reg[INFO_BEAT] | beat2_reg[INFO_BEAT]),
      .test_enable(1'b0),
      .gated_clk  (beat_clk)
  );

  always @(posedge beat_clk) begin
    if (!rst_n) begin
      beat1_reg <= {INFO_W{1'b0}};
      beat2_reg <= {INFO_W{1'b0}};
    end else begin
      beat1_reg <= beat;
      beat2_reg <= beat1_reg;
    end
  end

  always @(posedge beat_clk) begin
    settings1_reg <= {word_now, block_freq_reg, block_phase_reg};
    settings2_reg <= settings1_reg;
  end

  assign ct_read = block_valid_reg & ~emit_marker & ~block_markers_only_reg & tick_written[tick_slot];
  assign ct_buffer = buffer_reg;
  assign ct_address = {tick_reg, block_slot_reg};
  assign beat_info = beat2_reg;
  assign beat_phase = settings2_reg[15:0];
  assign beat_freq = settings2_reg[31:16];
  assign beat_word = settings2_reg[32];
  assign marker_push = emit_marker;
  assign marker_record = emit_second ? block_second_record_reg : block_marker_record_reg;

endmodule
