// Monitor context ownership proof

module bmcd_tmon_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        s0_valid,
    input logic        s0_marker,
    input logic [ 5:0] s0_slot,
    input logic [25:0] s0_tag,
    input logic [ 1:0] s0_rate,
    input logic        s0_on_time,
    input logic [31:0] s0_data,
    input logic [67:0] s0_desc,
    input logic        s1_valid,
    input logic        s1_marker,
    input logic [ 5:0] s1_slot,
    input logic [25:0] s1_tag,
    input logic [ 1:0] s1_rate,
    input logic        s1_on_time,
    input logic [31:0] s1_data,
    input logic [67:0] s1_desc,
    input logic        frame_relock,
    input logic [17:0] cfg_frame_ticks,
    input logic [15:0] cfg_signal_level,
    input logic [ 5:0] cfg_uw_threshold
);

  localparam int CONTEXTS = 8;

  /* verilator lint_off PINCONNECTEMPTY */
  bmcd_tmon dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s0_valid             (s0_valid),
      .s0_marker            (s0_marker),
      .s0_slot              (s0_slot),
      .s0_tag               (s0_tag),
      .s0_rate              (s0_rate),
      .s0_on_time           (s0_on_time),
      .s0_data              (s0_data),
      .s0_saturated         (1'b0),
      .s0_coef_error        (1'b0),
      .s0_desc              (s0_desc),
      .s1_valid             (s1_valid),
      .s1_marker            (s1_marker),
      .s1_slot              (s1_slot),
      .s1_tag               (s1_tag),
      .s1_rate              (s1_rate),
      .s1_on_time           (s1_on_time),
      .s1_data              (s1_data),
      .s1_saturated         (1'b0),
      .s1_coef_error        (1'b0),
      .s1_desc              (s1_desc),
      .frame_relock         (frame_relock),
      .frame_lengths        ({4{cfg_frame_ticks}}),
      .cfg_signal_level     (cfg_signal_level),
      .cfg_uw_threshold     (cfg_uw_threshold),
      .m_meas_valid         (),
      .m_meas_type          (),
      .m_meas_cause         (),
      .m_meas_outside       (),
      .m_meas_terminal      (),
      .m_meas_frame         (),
      .m_meas_slot          (),
      .m_meas_time_slot     (),
      .m_meas_offset        (),
      .m_meas_fraction      (),
      .m_meas_frequency     (),
      .stat_clear_measured  (1'b0),
      .stat_clear_no_monitor(1'b0),
      .stat_clear_no_signal (1'b0),
      .stat_clear_outside   (1'b0),
      .stat_clear_lost      (1'b0),
      .stat_measured        (),
      .stat_no_monitor      (),
      .stat_no_signal       (),
      .stat_outside         (),
      .stat_lost            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  wire  [CONTEXTS-1:0] load0 = dut.load0;
  wire  [CONTEXTS-1:0] load1 = dut.load1;
  wire  [CONTEXTS-1:0] busy = dut.busy;
  wire  [CONTEXTS-1:0] free_context = dut.free_context;

  // Owner of each context, set by a load and cleared by its result
  logic [CONTEXTS-1:0] owned_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= '0;
    end else begin
      owned_reg <= (owned_reg & ~free_context) | load0 | load1;
    end
  end

  // One burst per context
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (((load0 | load1) & busy) == '0);
      assert ((load0 & load1) == '0);
      assert ((load0 & (load0 - 1'b1)) == '0 && (load1 & (load1 - 1'b1)) == '0);
      assert ((free_context & ~busy) == '0);
      assert ((free_context & (free_context - 1'b1)) == '0);
      assert (busy == owned_reg);
    end
  end

  // Miss queue kept within its room
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (!dut.miss_queue.overrun);
      assert (dut.miss_count <= 7'd64);
    end
  end

  // Results in flight per context, for induction
  localparam int STAGES = 15;
  localparam logic [4:0] JOB_Q = 5'd26;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_flight
    logic [4:0] in_flight;

    always_comb begin
      in_flight = 5'(dut.jobs.schedule_active_reg && dut.jobs.schedule_context_reg == index);
      in_flight += 5'(dut.jobs.job_valid_reg && dut.jobs.job_side_reg[7:5] == index &&
                      dut.jobs.job_side_reg[4:0] >= JOB_Q);
      in_flight += 5'(dut.jobs.sum_valid_reg && dut.jobs.sum_side_reg[7:5] == index &&
                      dut.jobs.sum_side_reg[4:0] >= JOB_Q);
      for (int stage = 0; stage < STAGES; stage++) begin
        in_flight += 5'(dut.jobs.cordic.valid_reg[stage] &&
                        dut.jobs.cordic.side_reg[stage][7:5] == index &&
                        dut.jobs.cordic.side_reg[stage][4:0] >= JOB_Q);
      end
      in_flight += 5'(dut.jobs.result.first_valid_reg && dut.jobs.result.first_context_reg == index);
      in_flight += 5'(dut.jobs.result.second_valid_reg && dut.jobs.result.second_context_reg == index);
      in_flight += 5'(dut.result_valid && dut.result_context == index);
    end

    always_ff @(posedge clk) begin
      if (rst_n && started_reg) begin
        assert (in_flight <= 5'd1);
        assert (dut.jobs.scheduled_reg[index] == (in_flight == 5'd1));
        assert (!dut.jobs.scheduled_reg[index] || dut.done[index]);
        assert (!dut.done[index] || busy[index]);
      end
    end
  end

endmodule
