// bmcd_fft stream checker

module bmcd_fft_checker #(
    parameter int Latency = 41
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic        s_first,
    input logic [35:0] s_data_a,
    input logic [35:0] s_data_b,
    input logic        m_valid,
    input logic        m_first,
    input logic [ 5:0] m_bin_a,
    input logic [35:0] m_data_a,
    input logic [ 5:0] m_bin_b,
    input logic [35:0] m_data_b,
    input logic [25:0] m_tag,
    input logic        m_saturated,
    input logic        m_coef_error,
    input logic        m_hold_a,
    input logic        m_hold_b
);

  localparam int Beats = 32;
  localparam int Spacing = 40;

  // Track the bins of the tick being output
  logic [63:0] bins_seen;
  int beat_count;
  wire [63:0] bins_now = (64'd1 << m_bin_a) | (64'd1 << m_bin_b);
  wire [63:0] bins_before = m_first ? 64'd0 : bins_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bins_seen  <= 64'd0;
      beat_count <= 0;
    end else if (m_valid) begin
      bins_seen  <= bins_before | bins_now;
      beat_count <= m_first ? 1 : beat_count + 1;
    end
  end

  // Input ticks are 32 consecutive cycles at least 40 cycles apart
  a_input_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_first |=> (s_valid && !s_first) [* Beats - 1]);

  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_first |=> !(s_valid && s_first) [* Spacing - 1]);

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> !$isunknown(
      {s_first, s_data_a, s_data_b}
  ));

  // Output ticks are 32 consecutive beats
  a_output_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_first |=> (m_valid && !m_first) [* Beats - 1] ##1 !m_valid);

  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_first |-> ##Latency (m_valid && m_first));

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_first |-> m_valid);

  // No X on valid outputs
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_valid, m_first}));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_bin_a, m_bin_b, m_data_a, m_data_b, m_tag, m_saturated, m_coef_error}
  ));

  // Every bin exactly once per tick
  a_bins_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_bin_a != m_bin_b);

  a_bin_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> (bins_before & bins_now) == 64'd0);

  a_bins_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_first && beat_count == Beats - 1 |-> (bins_before | bins_now) == {64{1'b1}});

  // Hold marks come only with a pair
  a_hold_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_hold_a, m_hold_b}));

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_hold_a || m_hold_b |-> m_valid);

  // Tick marks stay fixed over a tick, checked once $stable looks back past reset
  logic settled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_reg <= 1'b0;
    else settled_reg <= 1'b1;
  end

  a_marks_stable :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && m_valid && !m_first |-> $stable(
      {m_tag, m_saturated, m_coef_error}
  ));

endmodule

bind bmcd_fft bmcd_fft_checker fft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_first     (s_first),
    .s_data_a    (s_data_a),
    .s_data_b    (s_data_b),
    .m_valid     (m_valid),
    .m_first     (m_first),
    .m_bin_a     (m_bin_a),
    .m_data_a    (m_data_a),
    .m_bin_b     (m_bin_b),
    .m_data_b    (m_data_b),
    .m_tag       (m_tag),
    .m_saturated (m_saturated),
    .m_coef_error(m_coef_error),
    .m_hold_a    (m_hold_a),
    .m_hold_b    (m_hold_b)
);
