// Post filter stage

module bmcd_post_fir #(
    parameter integer FILTER      = 0,
    parameter integer MIN_RATE    = 1,
    parameter integer KEEP_MASK   = 1,
    parameter integer KEEP_OFFSET = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [40:0] in_info,
    input  wire [31:0] in_data,
    output wire [40:0] out_info,
    output wire [31:0] out_data
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  localparam integer FILTER_HB1 = 0;
  localparam integer FILTER_HB2 = 1;
  localparam integer TAPS = (FILTER == FILTER_HB1) ? BMCD_HB1_TAPS :
                            (FILTER == FILTER_HB2) ? BMCD_HB2_TAPS : BMCD_RRC_TAPS;
  localparam integer FRAC = (FILTER == FILTER_HB1) ? BMCD_HB1_FRAC :
                            (FILTER == FILTER_HB2) ? BMCD_HB2_FRAC : BMCD_RRC_FRAC;
  localparam integer HALFBAND = (FILTER == FILTER_HB1 || FILTER == FILTER_HB2) ? 1 : 0;
  localparam integer PAIRS = (HALFBAND != 0) ? (TAPS + 1) / 4 : (TAPS - 1) / 2;
  localparam integer PRODUCTS = PAIRS + 1;
  localparam integer CENTER = (TAPS - 1) / 2;
  localparam integer HISTORY = TAPS - 1;
  localparam integer LEVELS = (PRODUCTS <= 1) ? 0 : (PRODUCTS <= 4) ? 1 : (PRODUCTS <= 16) ? 2 : 3;
  localparam integer PRE_W = BMCD_SAMPLE_W + 1;
  localparam integer PRODUCT_W = PRE_W + BMCD_COEF_W;
  localparam integer ACC_W = PRODUCT_W + 2 * LEVELS;
  localparam integer LATENCY = 5 + LEVELS;
  localparam integer CONTEXT_W = HISTORY * POST_SAMPLE_W;
  localparam integer SW = BMCD_SAMPLE_W;

  // Coefficient by tap index
  function signed [BMCD_COEF_W-1:0] coefficient;
    input integer index;
    begin
      if (FILTER == FILTER_HB1) begin
        coefficient = bmcd_hb1_coef(index);
      end else if (FILTER == FILTER_HB2) begin
        coefficient = bmcd_hb2_coef(index);
      end else begin
        coefficient = bmcd_rrc_coef(index);
      end
    end
  endfunction

  // Rates that run through this stage
  function uses_rate;
    input [BMCD_RATE_W-1:0] rate;
    begin
      case (MIN_RATE)
        0: uses_rate = 1'b1;
        1: uses_rate = rate != BMCD_RATE_4096;
        default: uses_rate = rate[1];
      endcase
    end
  endfunction

  // Saturate a rounded sum to one rail
  function [SW-1:0] saturate;
    input signed [ACC_W-1:0] value;
    begin
      if (value > $signed({{(ACC_W - SW) {1'b0}}, 1'b0, {(SW - 1) {1'b1}}})) begin
        saturate = {1'b0, {(SW - 1) {1'b1}}};
      end else if (value < $signed({{(ACC_W - SW) {1'b1}}, 1'b1, {(SW - 1) {1'b0}}})) begin
        saturate = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        saturate = value[SW-1:0];
      end
    end
  endfunction

  wire data_clk;
  wire busy;
  wire in_beat;
  wire in_active;

  reg [INFO_W-1:0] info1_reg;
  reg [INFO_W-1:0] info2_reg;
  reg [INFO_W-1:0] info_pipe_reg[1:LATENCY-3];
  reg [POST_SAMPLE_W-1:0] data1_reg;
  reg [POST_SAMPLE_W-1:0] data2_reg;
  reg [POST_SAMPLE_W-1:0] data_pipe_reg[1:LATENCY-3];
  reg [INFO_W-1:0] out_info_reg;
  reg [POST_SAMPLE_W-1:0] out_data_reg;

  reg valid1_reg;
  reg valid2_reg;
  reg [POST_LANE_SLOTS-1:0] context_valid_reg;
  reg save_pending_reg;
  reg [POST_LANE_SLOT_W-1:0] save_slot_reg;
  reg [CONTEXT_W-1:0] line_reg;

  wire read_now;
  wire write_now;
  wire [CONTEXT_W-1:0] context_data;

  // Stage activity
  assign in_beat   = in_info[INFO_BEAT];
  assign in_active = uses_rate(in_info[INFO_RATE_LSB+:BMCD_RATE_W]);

  bmcd_clock_gate gate (
      .clk        (clk),
      .enable     (~rst_n | in_beat | busy),
      .test_enable(1'b0),
      .gated_clk  (data_clk)
  );

  // Context read at block start, write after block end
  assign read_now  = in_beat & in_info[INFO_FIRST] & in_active;
  assign write_now = save_pending_reg & ~read_now;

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
      .write_data(line_reg),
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
  end

  // Delay line, loaded from the context at block start
  wire beat2 = info2_reg[INFO_BEAT];
  wire sample2 = info2_reg[INFO_SAMPLE];
  wire first2 = info2_reg[INFO_FIRST];
  wire last2 = info2_reg[INFO_LAST];
  wire active2 = uses_rate(info2_reg[INFO_RATE_LSB+:BMCD_RATE_W]);
  wire [POST_LANE_SLOT_W-1:0] slot2 = info2_reg[INFO_SLOT_LSB+:POST_LANE_SLOT_W];
  wire [      CONTEXT_W-1:0] base_line = first2 ? (valid2_reg ? context_data : {CONTEXT_W{1'b0}}) : line_reg;
  wire [CONTEXT_W+POST_SAMPLE_W-1:0] window = {base_line, data2_reg};
  wire line_clk;

  // Clock the delay line only for beats of the rates that use this stage
  bmcd_clock_gate line_gate (
      .clk        (clk),
      .enable     (beat2 & active2),
      .test_enable(1'b0),
      .gated_clk  (line_clk)
  );

  always @(posedge line_clk) begin
    if (sample2) begin
      line_reg <= window[CONTEXT_W-1:0];
    end else begin
      line_reg <= base_line;
    end
  end

  // Save and context valid bits
  always @(posedge data_clk) begin
    if (!rst_n) begin
      save_pending_reg  <= 1'b0;
      save_slot_reg     <= {POST_LANE_SLOT_W{1'b0}};
      context_valid_reg <= {POST_LANE_SLOTS{1'b0}};
    end else begin
      if (beat2 & active2 & last2) begin
        save_pending_reg <= 1'b1;
        save_slot_reg    <= slot2;
      end else if (write_now) begin
        save_pending_reg <= 1'b0;
      end
      if (write_now) begin
        context_valid_reg[save_slot_reg] <= 1'b1;
      end
    end
  end

  // Keep only the output phase on the symbol grid
  wire [2:0] keep_phase = info2_reg[INFO_TAG_LSB+:3] - KEEP_OFFSET[2:0];
  wire keep = (keep_phase & KEEP_MASK[2:0]) == 3'd0;
  reg [INFO_W-1:0] info3;

  always @(*) begin
    info3 = info2_reg;
    if (active2) begin
      info3[INFO_SAMPLE] = sample2 & keep;
    end
  end

  wire [PRODUCTS*PRODUCT_W-1:0] products_i;
  wire [PRODUCTS*PRODUCT_W-1:0] products_q;
  wire [ACC_W-1:0] sum_i;
  wire [ACC_W-1:0] sum_q;

  // Clock the arithmetic only for beats that leave as samples
  // Bypassed rates, dropped halfband phases, absent samples and markers keep
  // the pre-adders and products still, and their output data is never used.
  wire pre_clk;
  wire product_clk;
  wire compute2 = active2 & info3[INFO_SAMPLE];
  reg product_busy;

  bmcd_clock_gate pre_gate (
      .clk        (clk),
      .enable     (compute2),
      .test_enable(1'b0),
      .gated_clk  (pre_clk)
  );

  bmcd_clock_gate product_gate (
      .clk        (clk),
      .enable     (product_busy),
      .test_enable(1'b0),
      .gated_clk  (product_clk)
  );

  // Pre-add symmetric pairs
  reg [PRODUCTS*PRE_W-1:0] pre_i_reg;
  reg [PRODUCTS*PRE_W-1:0] pre_q_reg;
  genvar pair;

  generate
    for (pair = 0; pair < PRODUCTS; pair = pair + 1) begin : g_pair
      localparam integer TAP = (pair == PAIRS) ? CENTER : ((HALFBAND != 0) ? 2 * pair : pair);
      localparam integer MIRROR = TAPS - 1 - TAP;
      localparam signed [BMCD_COEF_W-1:0] COEF = coefficient(TAP);
      wire signed [SW-1:0] near_i = window[TAP*POST_SAMPLE_W+:SW];
      wire signed [SW-1:0] near_q = window[TAP*POST_SAMPLE_W+SW+:SW];
      wire signed [SW-1:0] far_i = window[MIRROR*POST_SAMPLE_W+:SW];
      wire signed [SW-1:0] far_q = window[MIRROR*POST_SAMPLE_W+SW+:SW];
      wire signed [PRE_W-1:0] pre_i = (pair == PAIRS) ? $signed(
          {near_i[SW-1], near_i}
      ) : near_i + far_i;
      wire signed [PRE_W-1:0] pre_q = (pair == PAIRS) ? $signed(
          {near_q[SW-1], near_q}
      ) : near_q + far_q;
      reg signed [PRODUCT_W-1:0] product_i_reg;
      reg signed [PRODUCT_W-1:0] product_q_reg;

      always @(posedge pre_clk) begin
        pre_i_reg[pair*PRE_W+:PRE_W] <= pre_i;
        pre_q_reg[pair*PRE_W+:PRE_W] <= pre_q;
      end

      // Multiply by the tap
      always @(posedge product_clk) begin
        product_i_reg <= $signed(pre_i_reg[pair*PRE_W+:PRE_W]) * COEF;
        product_q_reg <= $signed(pre_q_reg[pair*PRE_W+:PRE_W]) * COEF;
      end

      assign products_i[pair*PRODUCT_W+:PRODUCT_W] = product_i_reg;
      assign products_q[pair*PRODUCT_W+:PRODUCT_W] = product_q_reg;
    end
  endgenerate

  // Sum the products
  bmcd_post_adder_tree #(
      .COUNT (PRODUCTS),
      .WIDTH (PRODUCT_W),
      .LEVELS(LEVELS),
      .OUT_W (ACC_W)
  ) tree_i (
      .clk  (product_clk),
      .terms(products_i),
      .sum  (sum_i)
  );

  bmcd_post_adder_tree #(
      .COUNT (PRODUCTS),
      .WIDTH (PRODUCT_W),
      .LEVELS(LEVELS),
      .OUT_W (ACC_W)
  ) tree_q (
      .clk  (product_clk),
      .terms(products_q),
      .sum  (sum_q)
  );

  // Info and bypass data follow the filter latency
  integer stage;
  integer data_stage;
  integer busy_stage;

  always @(posedge data_clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LATENCY - 3; stage = stage + 1) begin
        info_pipe_reg[stage] <= {INFO_W{1'b0}};
      end
    end else begin
      info_pipe_reg[1] <= info3;
      for (stage = 2; stage <= LATENCY - 3; stage = stage + 1) begin
        info_pipe_reg[stage] <= info_pipe_reg[stage-1];
      end
    end
  end

  always @(posedge data_clk) begin
    data_pipe_reg[1] <= data2_reg;
    for (data_stage = 2; data_stage <= LATENCY - 3; data_stage = data_stage + 1) begin
      data_pipe_reg[data_stage] <= data_pipe_reg[data_stage-1];
    end
  end

  // Round, saturate or bypass
  localparam signed [ACC_W-1:0] HALF = (FRAC > 0) ? (1 <<< (FRAC - 1)) : 0;
  wire signed [ACC_W-1:0] rounded_i = ($signed(sum_i) + HALF) >>> FRAC;
  wire signed [ACC_W-1:0] rounded_q = ($signed(sum_q) + HALF) >>> FRAC;
  wire [INFO_W-1:0] last_info = info_pipe_reg[LATENCY-3];
  wire last_active = uses_rate(last_info[INFO_RATE_LSB+:BMCD_RATE_W]);

  always @(posedge data_clk) begin
    if (!rst_n) begin
      out_info_reg <= {INFO_W{1'b0}};
    end else begin
      out_info_reg <= last_info;
    end
  end

  always @(posedge data_clk) begin
    if (last_active) begin
      out_data_reg <= {saturate(rounded_q), saturate(rounded_i)};
    end else begin
      out_data_reg <= data_pipe_reg[LATENCY-3];
    end
  end

  // Activity for the clock gates
  // Products and tree levels move while a computed beat is in stages 1 to
  // LEVELS + 1, the stages that feed them.
  reg pipe_busy;
  integer product_stage;

  always @(*) begin
    product_busy = 1'b0;
    for (product_stage = 1; product_stage <= LEVELS + 1; product_stage = product_stage + 1) begin
      product_busy = product_busy | (info_pipe_reg[product_stage][INFO_BEAT] &
          info_pipe_reg[product_stage][INFO_SAMPLE] &
          uses_rate(info_pipe_reg[product_stage][INFO_RATE_LSB+:BMCD_RATE_W]));
    end
  end

  always @(*) begin
    pipe_busy = info1_reg[INFO_BEAT] | info2_reg[INFO_BEAT] | out_info_reg[INFO_BEAT] | save_pending_reg;
    for (busy_stage = 1; busy_stage <= LATENCY - 3; busy_stage = busy_stage + 1) begin
      pipe_busy = pipe_busy | info_pipe_reg[busy_stage][INFO_BEAT];
    end
  end

  assign busy = pipe_busy;
  assign out_info = out_info_reg;
  assign out_data = out_data_reg;

endmodule
