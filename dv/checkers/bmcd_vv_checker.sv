// Demodulator lane checker

module bmcd_vv_checker #(
    parameter int DESC_W = 68
) (
    input logic              clk,
    input logic              rst_n,
    input logic              overrun,
    input logic              crowded,
    input logic              m_valid,
    input logic [       1:0] m_kind,
    input logic [       5:0] m_slot,
    input logic [DESC_W-1:0] m_desc,
    input logic              back_in,
    input logic              back_out,
    input logic              polar_in,
    input logic              polar_out,
    input logic              polar_enable,
    input logic              queue_push,
    input logic              queue_beat,
    input logic              queue_enable,
    input logic              intake_move,
    input logic              intake_enable,
    input logic              active_work,
    input logic              active_enable,
    input logic              arg_in,
    input logic              arg_out,
    input logic              arg_enable,
    input logic [       9:0] stage_valid,
    input logic [       9:0] stage_enable
);

  `include "bmcd_defs.vh"

  localparam int BACK_LATENCY = 27;

  logic [63:0] open_reg;
  logic [BMCD_FRAME_W+BMCD_TICK_W-1:0] open_tag_reg[64];

  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] beat_tag = {
    m_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], m_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire erase_flags = m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] | m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR];
  wire erase_of_open = m_valid && m_kind == 2'd3 && open_reg[m_slot] && beat_tag == open_tag_reg[m_slot];

  // Track which slots have a burst open, and its start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else if (m_valid && m_kind == 2'd1) begin
      open_reg[m_slot] <= 1'b1;
      open_tag_reg[m_slot] <= beat_tag;
    end else if ((m_valid && m_kind == 2'd2) || erase_of_open) begin
      open_reg[m_slot] <= 1'b0;
    end
  end

  // No queue inside the lane overflows
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("vv lane queue overflow");

  // At most two bursts of a slot wait for their first decision
  assert property (@(posedge clk) disable iff (!rst_n) !crowded)
  else $error("vv burst started behind two bursts still waiting for their first decision");

  // Open, symbols and close alternate per slot
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_kind == 2'd1 |-> !open_reg[m_slot])
  else $error("vv open on slot %0d with a burst already open", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && (m_kind == 2'd0 || m_kind == 2'd2) |-> open_reg[m_slot])
  else $error("vv symbol or close on slot %0d with no burst open", m_slot);

  // Erase beats name their own slot, and erasures leave open bursts alone
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && m_kind == 2'd3 |-> m_desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] == m_slot)
  else $error("vv erase beat on slot %0d names another slot", m_slot);

  assert property (@(posedge clk) disable iff (!rst_n) erase_of_open |-> !erase_flags)
  else $error("vv erasure of slot %0d matches its open burst", m_slot);

  // An open burst ends early only through an abort or a cut, both marked relock
  assert property (@(posedge clk) disable iff (!rst_n)
                   erase_of_open |-> m_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK])
  else $error("vv open burst of slot %0d erased without the relock flag", m_slot);

  // Erase tokens keep their place beside the decision pipeline
  int since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset <= BACK_LATENCY) since_reset <= since_reset + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) since_reset > BACK_LATENCY |-> back_out == $past(
      back_in, BACK_LATENCY
  ))
  else $error("vv back latency differs from the erase delay");

  // Every load of a gated bank has its clock
  assert property (@(posedge clk) disable iff (!rst_n) polar_in |-> polar_enable)
  else $error("vv lane input or CORDIC loaded with its clock off");

  assert property (@(posedge clk) disable iff (!rst_n) queue_push || queue_beat |-> queue_enable)
  else $error("vv output queue or beat fields loaded with their clock off");

  assert property (@(posedge clk) disable iff (!rst_n) intake_move |-> intake_enable)
  else $error("vv intake queue moved with its clock off");

  assert property (@(posedge clk) disable iff (!rst_n) active_work |-> active_enable)
  else $error("vv active context loaded or stepped with its clock off");

  assert property (@(posedge clk) disable iff (!rst_n) arg_in |-> arg_enable)
  else $error("vv argument CORDIC loaded with its clock off");

  assert property (@(posedge clk) disable iff (!rst_n) (stage_valid & ~stage_enable) == '0)
  else $error("vv back stage %b loaded with its clock off", stage_valid & ~stage_enable);

  // A CORDIC valid bit at the output is cleared at the next edge, so the
  // stages behind a gate never keep a symbol once its clock stops
  assert property (@(posedge clk) disable iff (!rst_n) polar_out |-> polar_enable)
  else $error("vv polar CORDIC output held with its clock off");

  assert property (@(posedge clk) disable iff (!rst_n) arg_out |-> arg_enable)
  else $error("vv argument CORDIC output held with its clock off");

endmodule

bind bmcd_vv_lane bmcd_vv_checker vv_checker (
    .clk(clk),
    .rst_n(rst_n),
    .overrun(overrun),
    .crowded(crowded),
    .m_valid(m_valid),
    .m_kind(m_kind),
    .m_slot(m_slot),
    .m_desc(m_desc),
    .back_in(token_valid),
    .back_out(result_valid),
    .polar_in(valid_reg || polar_start || unit_start),
    .polar_out(polar_valid),
    .polar_enable(polar_enable),
    .queue_push(result_valid || result_erase || desc_valid || erase_marker),
    .queue_beat(beat),
    .queue_enable(queue_enable),
    .intake_move(front.intake.s_valid || front.intake.pop || front.intake.take),
    .intake_enable(front.intake.queue_enable),
    .active_work(front.loading || front.step || front.mark || front.cut || front.give_up_late),
    .active_enable(front.active_enable),
    .arg_in(back.s_valid),
    .arg_out(back.arg_valid),
    .arg_enable(back.arg_enable),
    .stage_valid({
      back.erase_delay_reg != '0 || back.s_erase,
      back.valid8_reg || back.valid9_reg || back.valid10_reg || back.m_valid,
      back.valid7_reg,
      back.valid6_reg,
      back.valid5,
      back.valid3_reg || back.valid4_reg || back.valid5,
      back.valid2_reg,
      back.valid1_reg,
      back.valid0_reg,
      back.arg_valid
    }),
    .stage_enable(back.stage_enable)
);
