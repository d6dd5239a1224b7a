// Post checker

module bmcd_post_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic [25:0] s_tag,
    input logic [ 5:0] s_bin_a,
    input logic [ 5:0] s_bin_b,
    input logic        desc_valid,
    input logic [67:0] desc,
    input logic        term_req,
    input logic        phase_req,
    input logic [ 5:0] phase_slot,
    input logic        m0_valid,
    input logic        m0_marker,
    input logic [ 5:0] m0_slot,
    input logic [25:0] m0_tag,
    input logic [71:0] frame_lengths,
    input logic        m1_valid,
    input logic        m1_marker,
    input logic [ 5:0] m1_slot,
    input logic [25:0] m1_tag,
    input logic        frame_relock
);

  `include "bmcd_defs.vh"

  // The two bins of a cycle go to different corner-turn banks
  bins_split :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_bin_a[5] != s_bin_b[5])
  else $error("bins %0d and %0d fall in one slot half", s_bin_a, s_bin_b);

  // Each lane carries only its own slots
  lane0_slots :
  assert property (@(posedge clk) disable iff (!rst_n) m0_valid |-> m0_slot[5] == 1'b0);

  lane1_slots :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid |-> m1_slot[5] == 1'b1);

  // Nothing leaves during reset or in the cycle after it
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m0_valid && !m1_valid && !term_req && !phase_req);

  // Output tags stay inside the length of their own frame
  function automatic logic [17:0] length_of(logic [25:0] tag);
    return frame_lengths[tag[19:18]*18+:18];
  endfunction

  lane0_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) m0_valid && !m0_marker |-> m0_tag[17:0] < length_of(
      m0_tag
  ))
  else
    $error(
        "slot %0d sample tag %h lies beyond its frame length %0d",
        m0_slot,
        m0_tag,
        length_of(
            m0_tag
        )
    );

  lane1_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid && !m1_marker |-> m1_tag[17:0] < length_of(
      m1_tag
  ))
  else
    $error(
        "slot %0d sample tag %h lies beyond its frame length %0d",
        m1_slot,
        m1_tag,
        length_of(
            m1_tag
        )
    );

  // Lookups are always addressed
  phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) phase_req |-> !$isunknown(phase_slot));

  descriptor_known :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !$isunknown(desc));

  // Plan's issue offset keeps descriptors out of the window between a slot's
  // prefetch read and its switch. The intake guards the window anyway, so this
  // only flags a plan timing that relies on the guard.
  switch_window_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(intake.lane0_clear && intake.lane0_dirty_reg && !lane0.issue.flush2_reg))
  else $error("descriptor for lane 0 slot %0d arrived during its switch", intake.lane0_clear_slot);

  switch_window_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(intake.lane1_clear && intake.lane1_dirty_reg && !lane1.issue.flush2_reg))
  else $error("descriptor for lane 1 slot %0d arrived during its switch", intake.lane1_clear_slot);

  // Erasure-only markers never overflow their queue
  erase_queue_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane0.output_stage.erase_push && lane0.output_stage.erase_fifo.full))
  else $error("lane 0 erasure queue overflow");

  erase_queue_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane1.output_stage.erase_push && lane1.output_stage.erase_fifo.full))
  else $error("lane 1 erasure queue overflow");

  // Every flush after a re-lock ends before a new descriptor reaches its slot
  logic flush_owed;
  assign flush_owed = intake.write_slot[5] ? lane1.issue.flush_reg[intake.write_slot[4:0]] :
      lane0.issue.flush_reg[intake.write_slot[4:0]];

  flush_before_store :
  assert property (@(posedge clk) disable iff (!rst_n) !(intake.store && flush_owed))
  else $error("descriptor stored for slot %0d before its re-lock flush", intake.write_slot);

  // A slot owes a flush only while it is marked for one
  logic [63:0] flush_marks;
  assign flush_marks = {lane1.issue.flush_reg, lane0.issue.flush_reg};

  owed_while_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (intake.erasure.owed_reg & ~flush_marks) == '0)
  else $error("slots %h owe a flush without a flush mark", intake.erasure.owed_reg & ~flush_marks);

  // Markers in flight through the filters fit their record queue
  int markers_in_flight[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      markers_in_flight[0] <= 0;
      markers_in_flight[1] <= 0;
    end else begin
      markers_in_flight[0] <= markers_in_flight[0] + int'(lane0.output_stage.marker_push) -
          int'(lane0.output_stage.pop);
      markers_in_flight[1] <= markers_in_flight[1] + int'(lane1.output_stage.marker_push) -
          int'(lane1.output_stage.pop);
    end
  end

  marker_queue_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) markers_in_flight[0] <= 16)
  else $error("lane 0 marker queue overflow");

  marker_queue_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) markers_in_flight[1] <= 16)
  else $error("lane 1 marker queue overflow");

  // Pending state of the slot a descriptor was written for, one cycle on
  logic erase_cleared;
  logic stored_reg;
  logic erased_reg;
  logic [5:0] written_slot_reg;
  logic pending_before_reg;
  assign erase_cleared = (intake.lane0_clear && {1'b0, intake.lane0_clear_slot} == intake.write_slot) ||
      (intake.lane1_clear && {1'b1, intake.lane1_clear_slot} == intake.write_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_reg <= 1'b0;
      erased_reg <= 1'b0;
    end else begin
      stored_reg <= intake.store;
      erased_reg <= intake.write && intake.erase_only && !erase_cleared;
    end
    written_slot_reg   <= intake.write_slot;
    pending_before_reg <= intake.pending_reg[intake.write_slot];
  end

  // A stored descriptor is pending next cycle, whatever clear met it
  descriptor_pending :
  assert property (@(posedge clk) disable iff (!rst_n) stored_reg |-> intake.pending_reg[written_slot_reg])
  else $error("descriptor for slot %0d was stored but is not pending", written_slot_reg);

  // An erasure-only descriptor leaves the slot's next descriptor alone
  erase_keeps_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      erased_reg |-> intake.pending_reg[written_slot_reg] == pending_before_reg)
  else $error("erasure-only descriptor changed the pending state of slot %0d", written_slot_reg);

  // Replacing a pending descriptor is allowed, and seen
  descriptor_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) intake.store && intake.pending_reg[intake.write_slot]);

  // One erasure entry per cycle, and an expiry only of a pending descriptor that no block takes
  erase_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !(intake.lane0_erase && intake.lane1_erase))
  else $error("erasure entries for both lanes in one cycle");

  expire_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake.expire |-> intake.pending_reg[intake.expire_slot] &&
      !(intake.expire_slot[5] ? intake.lane1_read && intake.lane1_slot == intake.expire_slot[4:0] :
        intake.lane0_read && intake.lane0_slot == intake.expire_slot[4:0]))
  else $error("slot %0d expired while not pending or read for a block", intake.expire_slot);

  // Replaced and expired descriptors are seen
  replaced_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      intake.erasure.kind3_reg == 2'd2 && (intake.lane0_erase || intake.lane1_erase));

  descriptor_expired :
  cover property (@(posedge clk) disable iff (!rst_n) intake.expire);

  // Samples of a slot leave in tag order, except around a re-lock
  // Tags are ordered by frame first, so frames of different lengths compare alike.
  // A slot idle for more than 128 frames would wrap the 8-bit frame field, so
  // its last sample is forgotten once the input has moved on by 64 frames.
  logic [25:0] last_tag[64];
  bit have_last[64];
  int relock_quiet;
  int input_frames;
  int last_frames[64];
  logic [7:0] input_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_frames <= 0;
      input_frame  <= 8'd0;
    end else if (s_valid && s_tag[25:18] != input_frame) begin
      input_frames <= input_frames + 1;
      input_frame  <= s_tag[25:18];
    end
  end

  function automatic bit recent(logic [5:0] slot);
    return have_last[slot] && input_frames - last_frames[slot] < 64;
  endfunction

  function automatic bit steps_back(logic [25:0] tag, logic [25:0] last);
    logic [7:0] frames;
    frames = tag[25:18] - last[25:18];
    if (frames == 8'd0) return tag[17:0] <= last[17:0];
    return frames[7];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || frame_relock || relock_quiet > 0) begin
      foreach (have_last[s]) have_last[s] <= 1'b0;
      relock_quiet <= frame_relock ? 1024 : (rst_n && relock_quiet > 0) ? relock_quiet - 1 : 0;
    end else begin
      if (m0_valid && !m0_marker) begin
        if (recent(m0_slot))
          samples_in_order_lane0 :
          assert (!steps_back(m0_tag, last_tag[m0_slot]))
          else $error("slot %0d sample tag %h is not after the previous one", m0_slot, m0_tag);
        have_last[m0_slot] <= 1'b1;
        last_tag[m0_slot]  <= m0_tag;
        last_frames[m0_slot] <= input_frames;
      end
      if (m1_valid && !m1_marker) begin
        if (recent(m1_slot))
          samples_in_order_lane1 :
          assert (!steps_back(m1_tag, last_tag[m1_slot]))
          else $error("slot %0d sample tag %h is not after the previous one", m1_slot, m1_tag);
        have_last[m1_slot] <= 1'b1;
        last_tag[m1_slot]  <= m1_tag;
        last_frames[m1_slot] <= input_frames;
      end
    end
  end

  // A burst that owes its opening marker is erased in the first unit, at or after the unit
  // holding its start, that leaves its slot out, so no lane carries such a debt past that unit
  logic [1:0] lane_write;
  logic [4:0] lane_write_slot[2];
  localparam int MARKER_OWED_BIT = BMCD_DESC_W + BMCD_RATE_W;
  logic [MARKER_OWED_BIT:0] lane_control[2];
  logic [1:0] lane_take;
  logic [31:0] lane_enable[2];
  logic [7:0] lane_frame[2];
  logic [14:0] lane_unit[2];
  logic [31:0] lane_owed[2];
  logic [31:0] lane_due[2];
  logic [7:0] start_frame[2][32];
  logic [14:0] start_unit[2][32];
  logic [31:0] due_reg[2];
  logic [1:0] taken_reg;
  logic [1:0] due_valid_reg;

  assign lane_write = {lane1.issue.prep_write_reg, lane0.issue.prep_write_reg};
  assign lane_write_slot[0] = lane0.issue.prep_slot_reg;
  assign lane_write_slot[1] = lane1.issue.prep_slot_reg;
  assign lane_control[0] = lane0.issue.prep_control_reg[MARKER_OWED_BIT:0];
  assign lane_control[1] = lane1.issue.prep_control_reg[MARKER_OWED_BIT:0];
  assign lane_take = {
    lane1.issue.take_new || lane1.issue.take_held, lane0.issue.take_new || lane0.issue.take_held
  };
  assign lane_enable[0] = lane0.issue.enable_reg;
  assign lane_enable[1] = lane1.issue.enable_reg;
  assign lane_frame[0] = lane0.issue.frame_reg;
  assign lane_frame[1] = lane1.issue.frame_reg;
  assign lane_unit[0] = lane0.issue.index_reg;
  assign lane_unit[1] = lane1.issue.index_reg;

  function automatic bit unit_reached(logic [7:0] frame, logic [14:0] unit, logic [7:0] limit_frame,
                                      logic [14:0] limit_unit);
    logic [7:0] difference;
    difference = frame - limit_frame;
    return (difference == 8'd0) ? unit >= limit_unit : !difference[7];
  endfunction

  always_comb
    for (int l = 0; l < 2; l++)
      for (int s = 0; s < 32; s++)
        lane_due[l][s] = lane_owed[l][s] && !lane_enable[l][s] &&
            unit_reached(lane_frame[l], lane_unit[l], start_frame[l][s], start_unit[l][s]);

  // Follow the marker debt and start of each slot from the lane's context writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_owed[0] <= '0;
      lane_owed[1] <= '0;
      taken_reg <= '0;
      due_valid_reg <= '0;
    end else begin
      taken_reg <= lane_take;
      for (int l = 0; l < 2; l++) begin
        if (lane_write[l]) begin
          lane_owed[l][lane_write_slot[l]]   <= lane_control[l][MARKER_OWED_BIT];
          start_frame[l][lane_write_slot[l]] <= lane_control[l][BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
          start_unit[l][lane_write_slot[l]]  <= lane_control[l][BMCD_DESC_START_LSB+3+:15];
        end
        if (taken_reg[l]) begin
          due_reg[l] <= lane_due[l];
          due_valid_reg[l] <= 1'b1;
        end
      end
    end
  end

  erased_before_next_unit_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_reg[0] && due_valid_reg[0] |-> (due_reg[0] & lane_owed[0]) == '0)
  else
    $error(
        "lane 0 slots %h still owe the marker of a burst left out after its start",
        due_reg[0] & lane_owed[0]
    );

  erased_before_next_unit_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_reg[1] && due_valid_reg[1] |-> (due_reg[1] & lane_owed[1]) == '0)
  else
    $error(
        "lane 1 slots %h still owe the marker of a burst left out after its start",
        due_reg[1] & lane_owed[1]
    );

  burst_erased_before_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken_reg != 2'b00 && (lane_due[0] | lane_due[1]) != '0);

endmodule
