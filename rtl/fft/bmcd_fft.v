// 64-point channelizer FFT

module bmcd_fft (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire        s_first,
    input wire [35:0] s_data_a,
    input wire [35:0] s_data_b,
    input wire [25:0] s_tag,
    input wire        s_saturated,
    input wire        s_coef_error,
    input wire [63:0] slot_idle,

    output wire        m_valid,
    output wire        m_first,
    output wire [ 5:0] m_bin_a,
    output wire [35:0] m_data_a,
    output wire [ 5:0] m_bin_b,
    output wire [35:0] m_data_b,
    output wire [25:0] m_tag,
    output wire        m_saturated,
    output wire        m_coef_error,
    output wire        m_hold_a,
    output wire        m_hold_b
);

  `include "bmcd_defs.vh"

  localparam integer POINT_W = 2 * BMCD_FFT_W;
  localparam integer COUNT_W = 5;
  localparam integer MARK_W = BMCD_TAG_W + 2;
  localparam [COUNT_W-1:0] LAST_COUNT = 5'd31;

  // Input window
  // A tick is taken only from its first cycle, so a partial tick after
  // reset is dropped instead of entering the pipeline out of phase.
  reg input_active_reg;
  reg [COUNT_W-1:0] input_count_reg;
  wire input_valid = s_valid && (s_first || input_active_reg);
  wire [COUNT_W-1:0] input_count = s_first ? {COUNT_W{1'b0}} : input_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      input_active_reg <= 1'b0;
      input_count_reg  <= {COUNT_W{1'b0}};
    end else if (input_valid) begin
      input_active_reg <= input_count != LAST_COUNT;
      input_count_reg  <= input_count + 1'b1;
    end
  end

  // Tick marks
  // The pipeline is longer than the tick spacing, so two ticks can be in
  // flight and their tags alternate between two holding registers.
  reg [MARK_W-1:0] mark_hold_reg[0:1];
  reg mark_write_reg;
  reg mark_read_reg;
  wire mark_take = s_valid && s_first;
  wire mark_hold_clk;

  bmcd_clock_gate mark_hold_gate (
      .clk        (clk),
      .enable     (~rst_n | mark_take),
      .test_enable(1'b0),
      .gated_clk  (mark_hold_clk)
  );

  always @(posedge mark_hold_clk) begin
    if (!rst_n) begin
      mark_hold_reg[0] <= {MARK_W{1'b0}};
      mark_hold_reg[1] <= {MARK_W{1'b0}};
      mark_write_reg   <= 1'b0;
    end else begin
      mark_hold_reg[mark_write_reg] <= {s_coef_error, s_saturated, s_tag};
      mark_write_reg <= ~mark_write_reg;
    end
  end

  // Stage 0
  wire stage0_bf1_valid;
  wire [COUNT_W-1:0] stage0_bf1_count;
  wire [POINT_W-1:0] stage0_bf1_a;
  wire [POINT_W-1:0] stage0_bf1_b;
  wire unused_stage0_bf1_next_valid;
  wire [COUNT_W-1:0] unused_stage0_bf1_next_count;

  bmcd_fft_stage #(
      .DELAY     (0),
      .ROTATE_BIT(-1)
  ) stage0_bf1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (input_valid),
      .in_count  (input_count),
      .in_a      (s_data_a),
      .in_b      (s_data_b),
      .hold_a    (1'b0),
      .hold_b    (1'b0),
      .next_valid(unused_stage0_bf1_next_valid),
      .next_count(unused_stage0_bf1_next_count),
      .out_valid (stage0_bf1_valid),
      .out_count (stage0_bf1_count),
      .out_a     (stage0_bf1_a),
      .out_b     (stage0_bf1_b)
  );

  wire stage0_bf2_next_valid;
  wire [COUNT_W-1:0] stage0_bf2_next_count;
  wire stage0_bf2_valid;
  wire [COUNT_W-1:0] stage0_bf2_count;
  wire [POINT_W-1:0] stage0_bf2_a;
  wire [POINT_W-1:0] stage0_bf2_b;

  bmcd_fft_stage #(
      .DELAY     (16),
      .ROTATE_BIT(4)
  ) stage0_bf2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage0_bf1_valid),
      .in_count  (stage0_bf1_count),
      .in_a      (stage0_bf1_a),
      .in_b      (stage0_bf1_b),
      .hold_a    (1'b0),
      .hold_b    (1'b0),
      .next_valid(stage0_bf2_next_valid),
      .next_count(stage0_bf2_next_count),
      .out_valid (stage0_bf2_valid),
      .out_count (stage0_bf2_count),
      .out_a     (stage0_bf2_a),
      .out_b     (stage0_bf2_b)
  );

  wire stage0_rot_valid;
  wire [COUNT_W-1:0] stage0_rot_count;
  wire [POINT_W-1:0] stage0_rot_a;
  wire [POINT_W-1:0] stage0_rot_b;

  bmcd_fft_rotator #(
      .STAGE(0)
  ) stage0_rot (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(stage0_bf2_next_valid),
      .load_count(stage0_bf2_next_count),
      .in_valid  (stage0_bf2_valid),
      .in_count  (stage0_bf2_count),
      .in_a      (stage0_bf2_a),
      .in_b      (stage0_bf2_b),
      .out_valid (stage0_rot_valid),
      .out_count (stage0_rot_count),
      .out_a     (stage0_rot_a),
      .out_b     (stage0_rot_b)
  );

  // Stage 1
  wire stage1_bf1_valid;
  wire [COUNT_W-1:0] stage1_bf1_count;
  wire [POINT_W-1:0] stage1_bf1_a;
  wire [POINT_W-1:0] stage1_bf1_b;
  wire unused_stage1_bf1_next_valid;
  wire [COUNT_W-1:0] unused_stage1_bf1_next_count;

  bmcd_fft_stage #(
      .DELAY     (8),
      .ROTATE_BIT(-1)
  ) stage1_bf1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage0_rot_valid),
      .in_count  (stage0_rot_count),
      .in_a      (stage0_rot_a),
      .in_b      (stage0_rot_b),
      .hold_a    (1'b0),
      .hold_b    (1'b0),
      .next_valid(unused_stage1_bf1_next_valid),
      .next_count(unused_stage1_bf1_next_count),
      .out_valid (stage1_bf1_valid),
      .out_count (stage1_bf1_count),
      .out_a     (stage1_bf1_a),
      .out_b     (stage1_bf1_b)
  );

  wire stage1_bf2_next_valid;
  wire [COUNT_W-1:0] stage1_bf2_next_count;
  wire stage1_bf2_valid;
  wire [COUNT_W-1:0] stage1_bf2_count;
  wire [POINT_W-1:0] stage1_bf2_a;
  wire [POINT_W-1:0] stage1_bf2_b;

  bmcd_fft_stage #(
      .DELAY     (4),
      .ROTATE_BIT(2)
  ) stage1_bf2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage1_bf1_valid),
      .in_count  (stage1_bf1_count),
      .in_a      (stage1_bf1_a),
      .in_b      (stage1_bf1_b),
      .hold_a    (1'b0),
      .hold_b    (1'b0),
      .next_valid(stage1_bf2_next_valid),
      .next_count(stage1_bf2_next_count),
      .out_valid (stage1_bf2_valid),
      .out_count (stage1_bf2_count),
      .out_a     (stage1_bf2_a),
      .out_b     (stage1_bf2_b)
  );

  wire stage1_rot_valid;
  wire [COUNT_W-1:0] stage1_rot_count;
  wire [POINT_W-1:0] stage1_rot_a;
  wire [POINT_W-1:0] stage1_rot_b;

  bmcd_fft_rotator #(
      .STAGE(1)
  ) stage1_rot (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(stage1_bf2_next_valid),
      .load_count(stage1_bf2_next_count),
      .in_valid  (stage1_bf2_valid),
      .in_count  (stage1_bf2_count),
      .in_a      (stage1_bf2_a),
      .in_b      (stage1_bf2_b),
      .out_valid (stage1_rot_valid),
      .out_count (stage1_rot_count),
      .out_a     (stage1_rot_a),
      .out_b     (stage1_rot_b)
  );

  // Stage 2
  wire stage2_bf1_valid;
  wire [COUNT_W-1:0] stage2_bf1_count;
  wire [POINT_W-1:0] stage2_bf1_a;
  wire [POINT_W-1:0] stage2_bf1_b;
  wire unused_stage2_bf1_next_valid;
  wire [COUNT_W-1:0] unused_stage2_bf1_next_count;

  bmcd_fft_stage #(
      .DELAY     (2),
      .ROTATE_BIT(-1)
  ) stage2_bf1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage1_rot_valid),
      .in_count  (stage1_rot_count),
      .in_a      (stage1_rot_a),
      .in_b      (stage1_rot_b),
      .hold_a    (1'b0),
      .hold_b    (1'b0),
      .next_valid(unused_stage2_bf1_next_valid),
      .next_count(unused_stage2_bf1_next_count),
      .out_valid (stage2_bf1_valid),
      .out_count (stage2_bf1_count),
      .out_a     (stage2_bf1_a),
      .out_b     (stage2_bf1_b)
  );

  wire stage2_bf2_next_valid;
  wire [COUNT_W-1:0] stage2_bf2_next_count;
  wire hold_a;
  wire hold_b;
  wire stage2_bf2_valid;
  wire [COUNT_W-1:0] stage2_bf2_count;
  wire [POINT_W-1:0] stage2_bf2_a;
  wire [POINT_W-1:0] stage2_bf2_b;

  bmcd_fft_stage #(
      .DELAY     (1),
      .ROTATE_BIT(0),
      .HOLD_PATHS(1)
  ) stage2_bf2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage2_bf1_valid),
      .in_count  (stage2_bf1_count),
      .in_a      (stage2_bf1_a),
      .in_b      (stage2_bf1_b),
      .hold_a    (hold_a),
      .hold_b    (hold_b),
      .next_valid(stage2_bf2_next_valid),
      .next_count(stage2_bf2_next_count),
      .out_valid (stage2_bf2_valid),
      .out_count (stage2_bf2_count),
      .out_a     (stage2_bf2_a),
      .out_b     (stage2_bf2_b)
  );

  // Output marks
  // Point 2w + path of the last window holds bin bitreverse6(2w + path).
  wire output_start = stage2_bf2_next_valid && stage2_bf2_next_count == {COUNT_W{1'b0}};

  reg m_first_reg;
  reg [MARK_W-1:0] m_mark_reg;
  wire mark_clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_first_reg <= 1'b0;
    end else begin
      m_first_reg <= output_start;
    end
  end

  bmcd_clock_gate mark_gate (
      .clk        (clk),
      .enable     (~rst_n | output_start),
      .test_enable(1'b0),
      .gated_clk  (mark_clk)
  );

  // Idle slots of the unit, taken at its first tick as post starts the unit
  reg [BMCD_SLOTS-1:0] unit_idle_reg;
  reg unit_seen_reg;
  reg [2:0] unit_tick_reg;
  wire [2:0] start_tick = mark_hold_reg[mark_read_reg][2:0];
  wire unit_begin = output_start & unit_seen_reg &
      ((start_tick == 3'd0) | (start_tick <= unit_tick_reg));
  wire [BMCD_SLOTS-1:0] unit_idle = unit_begin ? slot_idle : unit_idle_reg;

  always @(posedge mark_clk) begin
    if (!rst_n) begin
      m_mark_reg <= {MARK_W{1'b0}};
      mark_read_reg <= 1'b0;
      unit_idle_reg <= {BMCD_SLOTS{1'b0}};
      unit_seen_reg <= 1'b0;
      unit_tick_reg <= 3'd0;
    end else begin
      m_mark_reg <= mark_hold_reg[mark_read_reg];
      mark_read_reg <= ~mark_read_reg;
      unit_seen_reg <= 1'b1;
      unit_tick_reg <= start_tick;
      if (unit_begin) unit_idle_reg <= slot_idle;
    end
  end

  wire [COUNT_W-1:0] bin_reversed = {
    stage2_bf2_count[0],
    stage2_bf2_count[1],
    stage2_bf2_count[2],
    stage2_bf2_count[3],
    stage2_bf2_count[4]
  };

  // Hold the bins of slots idle at the unit's first tick and still idle now
  // A slot that turns busy during the unit, by a force-on write or by the
  // next unit's plan, is computed again from that point on.
  wire [COUNT_W-1:0] hold_bin = {
    stage2_bf2_next_count[0],
    stage2_bf2_next_count[1],
    stage2_bf2_next_count[2],
    stage2_bf2_next_count[3],
    stage2_bf2_next_count[4]
  };
  wire [5:0] hold_slot_a = {1'b0, hold_bin};
  wire [5:0] hold_slot_b = {1'b1, hold_bin};
  reg hold_a_reg;
  reg hold_b_reg;

  assign hold_a = stage2_bf2_next_valid & unit_idle[hold_slot_a] & slot_idle[hold_slot_a];
  assign hold_b = stage2_bf2_next_valid & unit_idle[hold_slot_b] & slot_idle[hold_slot_b];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_a_reg <= 1'b0;
      hold_b_reg <= 1'b0;
    end else begin
      hold_a_reg <= hold_a;
      hold_b_reg <= hold_b;
    end
  end

  assign m_valid = stage2_bf2_valid;
  assign m_first = m_first_reg;
  assign m_bin_a = {1'b0, bin_reversed};
  assign m_bin_b = {1'b1, bin_reversed};
  assign m_data_a = stage2_bf2_a;
  assign m_data_b = stage2_bf2_b;
  assign m_tag = m_mark_reg[BMCD_TAG_W-1:0];
  assign m_saturated = m_mark_reg[BMCD_TAG_W];
  assign m_coef_error = m_mark_reg[BMCD_TAG_W+1];
  assign m_hold_a = hold_a_reg;
  assign m_hold_b = hold_b_reg;

endmodule
