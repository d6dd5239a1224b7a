// Post checker

module bmcd_post_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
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
    input logic [17:0] cfg_frame_ticks,
    input logic        m1_valid,
    input logic        m1_marker,
    input logic [ 5:0] m1_slot,
    input logic [25:0] m1_tag
);

  `include "bmcd_defs.vh"

  // Pending next descriptors, as the intake sees them
  logic dut_clear0;
  logic dut_clear1;
  logic [4:0] dut_clear_slot0;
  logic [4:0] dut_clear_slot1;
  assign dut_clear0 = lane0.next_clear;
  assign dut_clear1 = lane1.next_clear;
  assign dut_clear_slot0 = lane0.next_clear_slot;
  assign dut_clear_slot1 = lane1.next_clear_slot;

  logic [63:0] pending;
  logic [ 5:0] desc_slot;
  assign desc_slot = desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];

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

  // Output tags stay inside the frame
  lane0_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) m0_valid && !m0_marker |-> m0_tag[17:0] < cfg_frame_ticks);

  lane1_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid && !m1_marker |-> m1_tag[17:0] < cfg_frame_ticks);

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

  // A descriptor should not replace one that is still pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (dut_clear0) pending[{1'b0, dut_clear_slot0}] <= 1'b0;
      if (dut_clear1) pending[{1'b1, dut_clear_slot1}] <= 1'b0;
      if (desc_valid) pending[desc_slot] <= 1'b1;
      descriptor_not_replaced :
      assert (!(desc_valid && pending[desc_slot]))
      else $error("descriptor for slot %0d replaces a pending one", desc_slot);
    end
  end

endmodule
