// Soft output stream proof

module bmcd_soft_out_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         record_push0,
    input logic [136:0] record_data0,
    input logic         record_push1,
    input logic [136:0] record_data1,
    input logic         word_push0,
    input logic [ 13:0] word_address0,
    input logic [ 63:0] word_data0,
    input logic         word_push1,
    input logic [ 13:0] word_address1,
    input logic [ 63:0] word_data1,
    input logic         m_soft_tready
);

  logic        m_soft_tvalid;
  logic [63:0] m_soft_tdata;
  logic        m_soft_tlast;

  /* verilator lint_off PINCONNECTEMPTY */
  bmcd_soft_out dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .record_push0          (record_push0),
      .record_data0          (record_data0),
      .record_push1          (record_push1),
      .record_data1          (record_data1),
      .word_push0            (word_push0),
      .word_address0         (word_address0),
      .word_data0            (word_data0),
      .word_push1            (word_push1),
      .word_address1         (word_address1),
      .word_data1            (word_data1),
      .m_soft_tvalid         (m_soft_tvalid),
      .m_soft_tready         (m_soft_tready),
      .m_soft_tdata          (m_soft_tdata),
      .m_soft_tlast          (m_soft_tlast),
      .release_valid         (),
      .release_slot          (),
      .release_pointer       (),
      .record_done           (),
      .record_done_plan_error()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Previous beat
  logic        past_valid_reg;
  logic        past_stalled_reg;
  logic [63:0] past_data_reg;
  logic        past_last_reg;

  always_ff @(posedge clk) begin
    past_valid_reg   <= rst_n;
    past_stalled_reg <= m_soft_tvalid && !m_soft_tready;
    past_data_reg    <= m_soft_tdata;
    past_last_reg    <= m_soft_tlast;
  end

  // A stalled beat is held
  always_ff @(posedge clk) begin
    if (rst_n && past_valid_reg && past_stalled_reg) begin
      assert (m_soft_tvalid);
      assert (m_soft_tdata == past_data_reg);
      assert (m_soft_tlast == past_last_reg);
    end
  end

  // No beat is pushed into a full output FIFO, and none leaves in reset
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (!(dut.out_push && dut.out_full));
      assert (dut.out_pending <= 4'd8);
    end
    if (!rst_n) assert (!m_soft_tvalid);
  end

  // Output FIFO and drain invariants for induction
  wire [2:0] out_gap = dut.out_fifo.write_pointer_reg - dut.out_fifo.read_pointer_reg;

  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (dut.out_count <= 4'd8);
      assert (out_gap == dut.out_count[2:0]);
      assert (dut.drain_state_reg <= 3'd6);
    end
  end

endmodule
