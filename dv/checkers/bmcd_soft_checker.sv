// Soft output checker

module bmcd_soft_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s0_valid,
    input logic [ 1:0] s0_kind,
    input logic        s1_valid,
    input logic [ 1:0] s1_kind,
    input logic        record_push0,
    input logic        record_push1,
    input logic        dropped0,
    input logic        dropped1,
    input logic        write_overrun,
    input logic [ 8:0] queue_count,
    input logic [ 8:0] record_count,
    input logic [ 8:0] shared_count,
    input logic        m_soft_tvalid,
    input logic        m_soft_tready,
    input logic [63:0] m_soft_tdata,
    input logic        m_soft_tlast,
    input logic        out_push,
    input logic [81:0] out_data,
    input logic        out_full,
    input logic [81:0] out_head,
    input logic        out_empty
);

  // Input to record push, LLR pipeline plus packer
  localparam int PIPELINE = 10;

  int closes = 0;
  int records = 0;

  // Count bursts closed or erased against records queued or dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closes  <= 0;
      records <= 0;
    end else begin
      closes <= closes + int'(s0_valid && s0_kind[1]) + int'(s1_valid && s1_kind[1]);
      records <= records + int'(record_push0) + int'(record_push1) + int'(dropped0) + int'(dropped1);
    end
  end

  // Output holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_soft_tvalid && !m_soft_tready |=> m_soft_tvalid && $stable(
      m_soft_tdata
  ) && $stable(
      m_soft_tlast
  ))
  else $error("soft output changed while stalled");

  // Nothing is offered in reset
  assert property (@(posedge clk) !rst_n |-> !m_soft_tvalid)
  else $error("soft output valid in reset");

  // Queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) !write_overrun)
  else $error("soft write queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 9'd384 && record_count <= 9'd384)
  else $error("soft record queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) shared_count <= 9'd256 && shared_count <= record_count)
  else $error("soft records other than plan errors beyond their share");

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= record_count)
  else $error("soft record queue holds records it does not count");

  // One record per closed burst, within the pipeline delay
  assert property (@(posedge clk) disable iff (!rst_n) records <= closes)
  else $error("soft queued more records than bursts closed");

  assert property (@(posedge clk) disable iff (!rst_n) closes - records <= 2 * PIPELINE)
  else $error("soft lost a record");

  // Output FIFO order
  logic [81:0] out_expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_expected.delete();
    end else begin
      if (m_soft_tready && !out_empty && out_expected.size() != 0) void'(out_expected.pop_front());
      if (out_push && !out_full) out_expected.push_back(out_data);
    end
  end

  formal_out_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_push && out_full))
  else $error("soft beat pushed into a full output FIFO");

  formal_out_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_empty |-> out_expected.size() != 0 && out_head == out_expected[0])
  else $error("soft output FIFO head %h out of order", out_head);

endmodule

bind bmcd_soft bmcd_soft_checker soft_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s0_valid     (s0_valid),
    .s0_kind      (s0_kind),
    .s1_valid     (s1_valid),
    .s1_kind      (s1_kind),
    .record_push0 (record_push[0]),
    .record_push1 (record_push[1]),
    .dropped0     (dropped[0]),
    .dropped1     (dropped[1]),
    .write_overrun(out.write_overrun),
    .queue_count  (out.queue_count_reg),
    .record_count (record_count_reg),
    .shared_count (shared_count_reg),
    .m_soft_tvalid(m_soft_tvalid),
    .m_soft_tready(m_soft_tready),
    .m_soft_tdata (m_soft_tdata),
    .m_soft_tlast (m_soft_tlast),
    .out_push     (out.out_push),
    .out_data     (out.out_data),
    .out_full     (out.out_full),
    .out_head     (out.out_head),
    .out_empty    (out.out_empty)
);
