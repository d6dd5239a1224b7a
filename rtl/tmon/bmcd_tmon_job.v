// Monitor job pipeline

module bmcd_tmon_job #(
    parameter integer CONTEXTS = 8,
    parameter integer EO_W     = 24
) (
    clk,
    rst_n,
    cfg_signal_level,
    cfg_uw_threshold,
    load,
    free_context,
    context_done,
    context_aborted,
    context_too_short,
    context_acquisition,
    context_lane,
    context_measured,
    context_sums,
    context_correlate,
    context_correlate_index,
    context_correlate_data,
    m_valid,
    m_context,
    m_cause,
    m_outside,
    m_offset,
    m_fraction,
    m_frequency
);

  `include "bmcd_defs.vh"

  localparam integer DATA_W = 2 * BMCD_SAMPLE_W;
  localparam integer WINDOW_INDEX_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [BMCD_SIGNAL_LEVEL_W-1:0] cfg_signal_level;
  input wire [BMCD_UW_THRESHOLD_W-1:0] cfg_uw_threshold;
  input wire [CONTEXTS-1:0] load;
  input wire [CONTEXTS-1:0] free_context;
  input wire [CONTEXTS-1:0] context_done;
  input wire [CONTEXTS-1:0] context_aborted;
  input wire [CONTEXTS-1:0] context_too_short;
  input wire [CONTEXTS-1:0] context_acquisition;
  input wire [CONTEXTS-1:0] context_lane;
  input wire [BMCD_MEASURED_W*CONTEXTS-1:0] context_measured;
  input wire [8*EO_W*CONTEXTS-1:0] context_sums;
  input wire [CONTEXTS-1:0] context_correlate;
  input wire [WINDOW_INDEX_W*CONTEXTS-1:0] context_correlate_index;
  input wire [DATA_W*CONTEXTS-1:0] context_correlate_data;
  output wire m_valid;
  output wire [BMCD_CONTEXT_W-1:0] m_context;
  output wire [BMCD_CAUSE_W-1:0] m_cause;
  output wire m_outside;
  output wire [BMCD_OFFSET_W-1:0] m_offset;
  output wire [BMCD_FRACTION_W-1:0] m_fraction;
  output wire [BMCD_MEAS_FREQ_W-1:0] m_frequency;

  localparam integer C_W = 22;
  localparam integer CORDIC_W = 26;
  localparam integer SIDE_W = BMCD_CONTEXT_W + BMCD_JOB_W;
  localparam [BMCD_JOB_W-1:0] JOB_P1 = BMCD_UW_CANDIDATES[BMCD_JOB_W-1:0];
  localparam [BMCD_JOB_W-1:0] JOB_Q1 = JOB_P1 + 1;
  localparam [BMCD_JOB_W-1:0] JOB_P2 = JOB_P1 + 2;
  localparam [BMCD_JOB_W-1:0] JOB_Q2 = JOB_P1 + 3;
  localparam [BMCD_JOB_W-1:0] JOB_P = JOB_P1 + 4;
  localparam [BMCD_JOB_W-1:0] JOB_Q = JOB_P1 + 5;
  localparam [BMCD_JOB_W-1:0] JOB_RELOCK = JOB_P1 + 6;
  localparam [BMCD_JOB_W-1:0] JOB_SHORT = JOB_P1 + 7;

  // Lowest set bit
  localparam integer ORDER_MASK_W = CONTEXTS;

  `include "bmcd_order.vh"

  // Schedule closed contexts onto the CORDIC
  reg schedule_active_reg;
  reg [BMCD_CONTEXT_W-1:0] schedule_context_reg;
  reg [BMCD_JOB_W-1:0] schedule_job_reg;
  reg [CONTEXTS-1:0] scheduled_reg;

  wire [CONTEXTS:0] next_pick = lowest_one_hot(context_done & ~scheduled_reg);
  wire [BMCD_CONTEXT_W-1:0] next_context = lowest_index(context_done & ~scheduled_reg);
  wire schedule_last = (schedule_job_reg >= JOB_Q);
  wire [BMCD_JOB_W-1:0] next_job = context_aborted[next_context] ? JOB_RELOCK :
                                   context_too_short[next_context] ? JOB_SHORT :
                                   context_acquisition[next_context] ? {BMCD_JOB_W{1'b0}} : JOB_P1;

  always @(posedge clk) begin
    if (!rst_n) begin
      schedule_active_reg  <= 1'b0;
      schedule_context_reg <= {BMCD_CONTEXT_W{1'b0}};
      schedule_job_reg     <= {BMCD_JOB_W{1'b0}};
      scheduled_reg        <= {CONTEXTS{1'b0}};
    end else begin
      if (!schedule_active_reg || schedule_last) begin
        schedule_active_reg <= next_pick[CONTEXTS];
        if (next_pick[CONTEXTS]) begin
          schedule_context_reg <= next_context;
          schedule_job_reg     <= next_job;
        end
      end else begin
        schedule_job_reg <= schedule_job_reg + 1'b1;
      end
      scheduled_reg <= (scheduled_reg | (next_pick[CONTEXTS] && (!schedule_active_reg || schedule_last) ?
                                         next_pick[CONTEXTS-1:0] : {CONTEXTS{1'b0}})) & ~free_context;
    end
  end

  // Keep the job stages, the CORDIC and the result stages clocked from a job until the
  // result has left them (2 job stages, 15 CORDIC stages and 3 result stages)
  localparam integer FLUSH_W = 5;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = 20;

  reg [FLUSH_W-1:0] flush_reg;
  wire job_clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= {FLUSH_W{1'b0}};
    end else if (schedule_active_reg) begin
      flush_reg <= FLUSH_CYCLES;
    end else if (flush_reg != {FLUSH_W{1'b0}}) begin
      flush_reg <= flush_reg - 1'b1;
    end
  end

  bmcd_clock_gate job_gate (
      .clk        (clk),
      .enable     (~rst_n | schedule_active_reg | (flush_reg != {FLUSH_W{1'b0}})),
      .test_enable(1'b0),
      .gated_clk  (job_clk)
  );

  // Job stage 0, operands
  wire [   C_W-1:0] correlation_i;
  wire [   C_W-1:0] correlation_q;
  wire              candidate_job = (schedule_job_reg < JOB_P1);
  wire [8*EO_W-1:0] job_sums = context_sums[schedule_context_reg*8*EO_W+:8*EO_W];

  bmcd_tmon_correlator #(
      .CONTEXTS(CONTEXTS),
      .C_W     (C_W)
  ) correlator (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (load),
      .correlate      (context_correlate),
      .lane           (context_lane),
      .correlate_index(context_correlate_index),
      .correlate_data (context_correlate_data),
      .read_context   (schedule_context_reg),
      .read_candidate (candidate_job ? schedule_job_reg : {BMCD_JOB_W{1'b0}}),
      .read_i         (correlation_i),
      .read_q         (correlation_q)
  );

  reg                     job_valid_reg;
  reg        [SIDE_W-1:0] job_side_reg;
  reg                     job_tone_q_reg;
  reg signed [  EO_W-1:0] first_reg      [0:3];
  reg signed [  EO_W-1:0] second_reg     [0:3];

  integer                 part;
  integer                 rail;

  always @(posedge job_clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
    end else begin
      job_valid_reg <= schedule_active_reg;
    end
  end

  // Parts are E_I, E_Q, O_I, O_Q of one half
  always @(posedge job_clk) begin
    if (schedule_active_reg) begin
      job_side_reg <= {schedule_context_reg, schedule_job_reg};
      job_tone_q_reg <= (schedule_job_reg == JOB_Q1) || (schedule_job_reg == JOB_Q2) ||
                        (schedule_job_reg == JOB_Q);
      for (part = 0; part < 4; part = part + 1) begin
        first_reg[part]  <= {EO_W{1'b0}};
        second_reg[part] <= {EO_W{1'b0}};
      end
      case (schedule_job_reg)
        JOB_P1, JOB_Q1, JOB_P, JOB_Q: begin
          first_reg[0] <= job_sums[0*EO_W+:EO_W];
          first_reg[1] <= job_sums[1*EO_W+:EO_W];
          first_reg[2] <= job_sums[2*EO_W+:EO_W];
          first_reg[3] <= job_sums[3*EO_W+:EO_W];
          if (schedule_job_reg >= JOB_P) begin
            second_reg[0] <= job_sums[4*EO_W+:EO_W];
            second_reg[1] <= job_sums[5*EO_W+:EO_W];
            second_reg[2] <= job_sums[6*EO_W+:EO_W];
            second_reg[3] <= job_sums[7*EO_W+:EO_W];
          end
        end
        JOB_P2, JOB_Q2: begin
          first_reg[0] <= job_sums[4*EO_W+:EO_W];
          first_reg[1] <= job_sums[5*EO_W+:EO_W];
          first_reg[2] <= job_sums[6*EO_W+:EO_W];
          first_reg[3] <= job_sums[7*EO_W+:EO_W];
        end
        JOB_RELOCK, JOB_SHORT: ;
        default: begin
          first_reg[0] <= {{(EO_W - C_W) {correlation_i[C_W-1]}}, correlation_i};
          first_reg[1] <= {{(EO_W - C_W) {correlation_q[C_W-1]}}, correlation_q};
        end
      endcase
    end
  end

  // Job stage 1, add the halves
  reg                     sum_valid_reg;
  reg        [SIDE_W-1:0] sum_side_reg;
  reg                     sum_tone_q_reg;
  reg signed [    EO_W:0] total_reg      [0:3];

  always @(posedge job_clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= job_valid_reg;
    end
  end

  always @(posedge job_clk) begin
    if (job_valid_reg) begin
      sum_side_reg   <= job_side_reg;
      sum_tone_q_reg <= job_tone_q_reg;
      for (rail = 0; rail < 4; rail = rail + 1) begin
        total_reg[rail] <= {first_reg[rail][EO_W-1], first_reg[rail]} +
                           {second_reg[rail][EO_W-1], second_reg[rail]};
      end
    end
  end

  // P = (E_I + O_Q, E_Q - O_I), Q = (E_I - O_Q, E_Q + O_I)
  wire signed [    CORDIC_W-1:0] e_i = {total_reg[0][EO_W], total_reg[0]};
  wire signed [    CORDIC_W-1:0] e_q = {total_reg[1][EO_W], total_reg[1]};
  wire signed [    CORDIC_W-1:0] o_i = {total_reg[2][EO_W], total_reg[2]};
  wire signed [    CORDIC_W-1:0] o_q = {total_reg[3][EO_W], total_reg[3]};
  wire signed [    CORDIC_W-1:0] tone_x = sum_tone_q_reg ? e_i - o_q : e_i + o_q;
  wire signed [    CORDIC_W-1:0] tone_y = sum_tone_q_reg ? e_q + o_i : e_q - o_i;

  wire                           cordic_valid;
  wire        [BMCD_ANGLE_W-1:0] cordic_angle;
  wire        [      CORDIC_W:0] cordic_magnitude;
  wire        [      SIDE_W-1:0] cordic_side;

  bmcd_cordic #(
      .IN_W  (CORDIC_W),
      .SIDE_W(SIDE_W)
  ) cordic (
      .clk        (job_clk),
      .rst_n      (rst_n),
      .s_valid    (sum_valid_reg),
      .s_x        (tone_x),
      .s_y        (tone_y),
      .s_side     (sum_side_reg),
      .m_valid    (cordic_valid),
      .m_angle    (cordic_angle),
      .m_magnitude(cordic_magnitude),
      .m_side     (cordic_side)
  );

  // Collect results
  bmcd_tmon_result #(
      .CONTEXTS(CONTEXTS),
      .MAG_W   (CORDIC_W + 1)
  ) result (
      .clk                (job_clk),
      .rst_n              (rst_n),
      .cfg_signal_level   (cfg_signal_level),
      .cfg_uw_threshold   (cfg_uw_threshold),
      .s_valid            (cordic_valid),
      .s_context          (cordic_side[BMCD_JOB_W+:BMCD_CONTEXT_W]),
      .s_job              (cordic_side[BMCD_JOB_W-1:0]),
      .s_angle            (cordic_angle),
      .s_magnitude        (cordic_magnitude),
      .context_measured   (context_measured),
      .context_acquisition(context_acquisition),
      .m_valid            (m_valid),
      .m_context          (m_context),
      .m_cause            (m_cause),
      .m_outside          (m_outside),
      .m_offset           (m_offset),
      .m_fraction         (m_fraction),
      .m_frequency        (m_frequency)
  );

endmodule
