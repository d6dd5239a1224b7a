// Slot phase and NCO rotator

module bmcd_post_rotator (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [40:0] in_info,
    input  wire [31:0] in_data,
    input  wire [15:0] block_phase,
    input  wire        beat_word,
    input  wire [15:0] block_freq,
    output wire [40:0] out_info,
    output wire [31:0] out_data
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"
  `include "bmcd_post_sine_table.vh"

  localparam integer NCO_W = 22;
  localparam integer CONTEXT_W = NCO_W + BMCD_FREQ_W;
  localparam integer SW = BMCD_SAMPLE_W;
  localparam integer TRIG_W = 16;
  localparam integer PRODUCT_W = SW + TRIG_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer INDEX_W = 11;

  wire data_clk;
  wire in_beat = in_info[INFO_BEAT];
  reg  busy;

  bmcd_clock_gate gate (
      .clk        (clk),
      .enable     (~rst_n | in_beat | busy),
      .test_enable(1'b0),
      .gated_clk  (data_clk)
  );

  reg [INFO_W-1:0] info1_reg;
  reg [INFO_W-1:0] info2_reg;
  reg [INFO_W-1:0] info3_reg;
  reg [INFO_W-1:0] info4_reg;
  reg [INFO_W-1:0] info5_reg;
  reg [INFO_W-1:0] out_info_reg;
  reg [POST_SAMPLE_W-1:0] data1_reg;
  reg [POST_SAMPLE_W-1:0] data2_reg;
  reg [POST_SAMPLE_W-1:0] data3_reg;
  reg [POST_SAMPLE_W-1:0] data4_reg;
  reg [POST_SAMPLE_W-1:0] out_data_reg;

  reg [15:0] phase_reg;
  reg [BMCD_FREQ_W-1:0] freq_reg;
  reg word1_reg;
  reg word2_reg;
  reg valid1_reg;
  reg valid2_reg;
  reg [POST_LANE_SLOTS-1:0] context_valid_reg;
  reg save_pending_reg;
  reg [POST_LANE_SLOT_W-1:0] save_slot_reg;
  reg [NCO_W-1:0] nco_phase_reg;
  reg [BMCD_FREQ_W-1:0] nco_freq_reg;

  wire read_now = in_beat & in_info[INFO_FIRST];
  wire write_now = save_pending_reg & ~read_now;
  wire [CONTEXT_W-1:0] context_data;

  // NCO context, read at block start and written after block end
  bmcd_ram_sp #(
      .DEPTH     (POST_LANE_SLOTS),
      .WIDTH     (CONTEXT_W),
      .OUTPUT_REG(1)
  ) context_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (read_now | write_now),
      .write     (write_now),
      .address   (read_now ? in_info[INFO_SLOT_LSB+:POST_LANE_SLOT_W] : save_slot_reg),
      .write_data({nco_freq_reg, nco_phase_reg}),
      .read_data (context_data)
  );

  // Entry registers cover the context read
  always @(posedge data_clk) begin
    if (!rst_n) begin
      info1_reg <= {INFO_W{1'b0}};
      info2_reg <= {INFO_W{1'b0}};
    end else begin
      info1_reg <= in_beat ? in_info : {INFO_W{1'b0}};
      info2_reg <= info1_reg;
    end
  end

  always @(posedge data_clk) begin
    data1_reg  <= in_data;
    data2_reg  <= data1_reg;
    valid1_reg <= context_valid_reg[in_info[INFO_SLOT_LSB+:POST_LANE_SLOT_W]];
    valid2_reg <= valid1_reg;
    word1_reg  <= beat_word;
    word2_reg  <= word1_reg;
  end

  // Block settings, taken with the first beat
  // They move on in two steps, because the next block's first beat arrives
  // while the last beats of this one are still in the entry registers.
  reg [15:0] phase1_reg;
  reg [BMCD_FREQ_W-1:0] freq1_reg;
  wire settings_clk;

  bmcd_clock_gate settings_gate (
      .clk        (clk),
      .enable     (read_now | (info1_reg[INFO_BEAT] & info1_reg[INFO_FIRST])),
      .test_enable(1'b0),
      .gated_clk  (settings_clk)
  );

  always @(posedge settings_clk) begin
    if (read_now) begin
      phase1_reg <= block_phase;
      freq1_reg  <= block_freq;
    end
    if (info1_reg[INFO_BEAT] & info1_reg[INFO_FIRST]) begin
      phase_reg <= phase1_reg;
      freq_reg  <= freq1_reg;
    end
  end

  // Advance the NCO, phase continuous when a new word takes over
  wire beat2 = info2_reg[INFO_BEAT];
  wire first2 = info2_reg[INFO_FIRST];
  wire [NCO_W-1:0] stored_phase = valid2_reg ? context_data[NCO_W-1:0] : {NCO_W{1'b0}};
  wire [BMCD_FREQ_W-1:0] stored_freq = valid2_reg ? context_data[NCO_W+:BMCD_FREQ_W] : {BMCD_FREQ_W{1'b0}};
  wire [NCO_W-1:0] phase_now = first2 ? stored_phase : nco_phase_reg;
  wire [BMCD_FREQ_W-1:0] freq_held = first2 ? stored_freq : nco_freq_reg;
  wire [BMCD_FREQ_W-1:0] freq_now = word2_reg ? freq_reg : freq_held;
  wire [NCO_W-1:0] freq_wide = {{(NCO_W - BMCD_FREQ_W) {freq_now[BMCD_FREQ_W-1]}}, freq_now};
  reg [15:0] angle_reg;

  always @(posedge data_clk) begin
    if (beat2) begin
      nco_freq_reg <= freq_now;
      if (info2_reg[INFO_SAMPLE]) begin
        nco_phase_reg <= phase_now + freq_wide;
      end else begin
        nco_phase_reg <= phase_now;
      end
    end
    angle_reg <= phase_reg + phase_now[NCO_W-1-:16];
  end

  // Save and context valid bits
  always @(posedge data_clk) begin
    if (!rst_n) begin
      save_pending_reg  <= 1'b0;
      save_slot_reg     <= {POST_LANE_SLOT_W{1'b0}};
      context_valid_reg <= {POST_LANE_SLOTS{1'b0}};
    end else begin
      if (beat2 & info2_reg[INFO_LAST]) begin
        save_pending_reg <= 1'b1;
        save_slot_reg    <= info2_reg[INFO_SLOT_LSB+:POST_LANE_SLOT_W];
      end else if (write_now) begin
        save_pending_reg <= 1'b0;
      end
      if (write_now) begin
        context_valid_reg[save_slot_reg] <= 1'b1;
      end
    end
  end

  // Look up cosine and sine
  wire [15:0] angle_rounded = angle_reg + 16'd16;
  wire [INDEX_W-1:0] index = angle_rounded[15-:INDEX_W];

  // Fraction below the table step
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fraction = ^angle_rounded[15-INDEX_W:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] quadrant = index[10:9];
  wire [8:0] offset = index[8:0];
  wire [9:0] offset_mirror = 10'd512 - {1'b0, offset};
  wire [15:0] sine_near = {1'b0, bmcd_post_sine({1'b0, offset})};
  wire [15:0] sine_far = {1'b0, bmcd_post_sine(offset_mirror)};
  reg signed [TRIG_W-1:0] cosine_reg;
  reg signed [TRIG_W-1:0] sine_reg;

  always @(posedge data_clk) begin
    case (quadrant)
      2'd0: begin
        cosine_reg <= sine_far;
        sine_reg   <= sine_near;
      end
      2'd1: begin
        cosine_reg <= -sine_near;
        sine_reg   <= sine_far;
      end
      2'd2: begin
        cosine_reg <= -sine_far;
        sine_reg   <= -sine_near;
      end
      default: begin
        cosine_reg <= sine_near;
        sine_reg   <= -sine_far;
      end
    endcase
  end

  // Multiply by exp(-j angle)
  reg signed [PRODUCT_W-1:0] ic_reg;
  reg signed [PRODUCT_W-1:0] qs_reg;
  reg signed [PRODUCT_W-1:0] qc_reg;
  reg signed [PRODUCT_W-1:0] is_reg;
  wire signed [SW-1:0] sample_i = data4_reg[SW-1:0];
  wire signed [SW-1:0] sample_q = data4_reg[2*SW-1:SW];

  always @(posedge data_clk) begin
    ic_reg <= sample_i * cosine_reg;
    qs_reg <= sample_q * sine_reg;
    qc_reg <= sample_q * cosine_reg;
    is_reg <= sample_i * sine_reg;
  end

  // Round and saturate
  function [SW-1:0] saturate;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] rounded;
    begin
      rounded = (value + (1 <<< 14)) >>> 15;
      if (rounded > $signed({{(SUM_W - SW + 1) {1'b0}}, {(SW - 1) {1'b1}}})) begin
        saturate = {1'b0, {(SW - 1) {1'b1}}};
      end else if (rounded < -$signed({{(SUM_W - SW) {1'b0}}, 1'b1, {(SW - 1) {1'b0}}})) begin
        saturate = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        saturate = rounded[SW-1:0];
      end
    end
  endfunction

  wire signed [SUM_W-1:0] sum_i = $signed(
      {ic_reg[PRODUCT_W-1], ic_reg}
  ) + $signed(
      {qs_reg[PRODUCT_W-1], qs_reg}
  );
  wire signed [SUM_W-1:0] sum_q = $signed(
      {qc_reg[PRODUCT_W-1], qc_reg}
  ) - $signed(
      {is_reg[PRODUCT_W-1], is_reg}
  );

  always @(posedge data_clk) begin
    out_data_reg <= {saturate(sum_q), saturate(sum_i)};
  end

  // Info follows the datapath
  always @(posedge data_clk) begin
    if (!rst_n) begin
      info3_reg    <= {INFO_W{1'b0}};
      info4_reg    <= {INFO_W{1'b0}};
      info5_reg    <= {INFO_W{1'b0}};
      out_info_reg <= {INFO_W{1'b0}};
    end else begin
      info3_reg    <= info2_reg;
      info4_reg    <= info3_reg;
      info5_reg    <= info4_reg;
      out_info_reg <= info5_reg;
    end
  end

  always @(posedge data_clk) begin
    data3_reg <= data2_reg;
    data4_reg <= data3_reg;
  end

  always @(*) begin
    busy = info1_reg[INFO_BEAT] | info2_reg[INFO_BEAT] | info3_reg[INFO_BEAT] | info4_reg[INFO_BEAT] |
        info5_reg[INFO_BEAT] | out_info_reg[INFO_BEAT] | save_pending_reg;
  end

  assign out_info = out_info_reg;
  assign out_data = out_data_reg;

endmodule
