// Demodulator lane

module bmcd_vv_lane #(
    parameter integer LANE_BIT = 5,
    parameter integer LANE     = 0,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       4:0] cfg_half_window,
    input  wire              unit_start,
    input  wire              s_valid,
    input  wire              s_marker,
    input  wire [       5:0] s_slot,
    input  wire [      25:0] s_tag,
    input  wire              s_on_time,
    input  wire [      31:0] s_data,
    input  wire              s_saturated,
    input  wire              s_coef_error,
    input  wire [DESC_W-1:0] s_desc,
    output reg               m_valid,
    output reg  [       1:0] m_kind,
    output reg  [       5:0] m_slot,
    output reg  [       1:0] m_modulation,
    output reg  [      31:0] m_current,
    output reg  [      31:0] m_previous,
    output reg  [       2:0] m_decision,
    output reg               m_last,
    output reg  [DESC_W-1:0] m_desc,
    output reg  [       7:0] m_esn0,
    output reg  [       8:0] m_marked,
    output reg               m_coef_error,
    output wire              started,
    output wire              missed,
    output wire              erased
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  localparam [1:0] KIND_SYMBOL = 2'd0;
  localparam [1:0] KIND_OPEN = 2'd1;
  localparam [1:0] KIND_CLOSE = 2'd2;
  localparam [1:0] KIND_ERASE = 2'd3;
  localparam integer POLAR_SIDE_W = 6 + BMCD_TAG_W + 32 + 2;
  localparam integer GIVE_UP_UNITS = 16;
  localparam integer BUNDLE_W = 95;
  localparam integer ERASE_W = 6 + BMCD_DESC_W;
  localparam integer POLAR_STAGES = 15;

  // Register the post lane
  wire                   polar_clk;
  reg                    valid_reg;
  reg                    marker_reg;
  reg  [            5:0] slot_reg;
  reg  [ BMCD_TAG_W-1:0] tag_reg;
  reg                    on_time_reg;
  reg  [           31:0] data_reg;
  reg                    saturated_reg;
  reg                    coef_reg;
  reg  [BMCD_DESC_W-1:0] desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
    end
  end

  always @(posedge polar_clk) begin
    if (s_valid) begin
      marker_reg    <= s_marker;
      slot_reg      <= s_slot;
      tag_reg       <= s_tag;
      on_time_reg   <= s_on_time;
      data_reg      <= s_data;
      saturated_reg <= s_saturated;
      coef_reg      <= s_coef_error;
      desc_reg      <= s_desc;
    end
  end

  // Sort the markers
  // Erasures leave at once. Opening and abort markers of data bursts join the
  // symbols through the CORDIC, so the front sees them in stream order.
  wire [BMCD_DESC_FLAGS_W-1:0] flags = desc_reg[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
  wire data_type = (desc_reg[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] == BMCD_TYPE_DATA);
  wire erase_flag = flags[BMCD_FLAG_PLAN_ERROR] | flags[BMCD_FLAG_ERASE];
  wire erase_marker = valid_reg & marker_reg & erase_flag & (data_type | flags[BMCD_FLAG_PLAN_ERROR]);
  wire stream_marker = valid_reg & marker_reg & ~erase_flag & data_type;
  wire symbol = valid_reg & ~marker_reg & on_time_reg;

  // Token body, the fields of a marker that its tag and slot do not carry
  wire [31:0] marker_body = {
    flags[BMCD_FLAG_COEF_ERROR],
    flags[BMCD_FLAG_RELOCK],
    desc_reg[BMCD_DESC_TS_LSB+:BMCD_TS_W],
    desc_reg[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W],
    desc_reg[BMCD_DESC_LEN_LSB+:BMCD_LEN_W],
    desc_reg[BMCD_DESC_MOD_LSB+:BMCD_MOD_W],
    desc_reg[BMCD_DESC_RATE_LSB+:BMCD_RATE_W]
  };
  wire [31:0] polar_body = stream_marker ? marker_body : {30'd0, coef_reg, saturated_reg};

  // Silence timers, one per slot
  // Every beat of a slot restarts its timer, which counts time-base units.
  // When it runs out a silence token enters the stream while the front is
  // idle. Tokens are kept PROBE_GAP cycles apart, so the front has repeated
  // one as L symbols before the next one arrives.
  localparam integer PROBE_GAP = 64;
  wire probe_due;
  wire [5:0] probe_slot;
  wire front_idle;
  reg [5:0] probe_wait_reg;
  wire probe = probe_due & ~valid_reg & front_idle & (probe_wait_reg == 6'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_wait_reg <= 6'd0;
    end else if (probe) begin
      probe_wait_reg <= PROBE_GAP[5:0] - 6'd1;
    end else if (probe_wait_reg != 6'd0) begin
      probe_wait_reg <= probe_wait_reg - 6'd1;
    end
  end

  // Clock the intake, the timers and the CORDIC only while tokens pass
  // The count covers every CORDIC stage, so the last stage still sees the
  // edge that clears its valid bit. Unit starts age the armed timers.
  wire polar_start = symbol | stream_marker | probe;
  reg [3:0] polar_count_reg;
  wire polar_enable = ~rst_n | s_valid | valid_reg | probe | unit_start | (polar_count_reg != 4'd0);

  bmcd_clock_gate polar_gate (
      .clk        (clk),
      .enable     (polar_enable),
      .test_enable(1'b0),
      .gated_clk  (polar_clk)
  );

  always @(posedge polar_clk) begin
    if (!rst_n) begin
      polar_count_reg <= 4'd0;
    end else if (polar_start) begin
      polar_count_reg <= POLAR_STAGES[3:0];
    end else if (polar_count_reg != 4'd0) begin
      polar_count_reg <= polar_count_reg - 4'd1;
    end
  end

  bmcd_give_up_timers #(
      .UNITS   (GIVE_UP_UNITS),
      .LANE_BIT(LANE_BIT),
      .LANE    (LANE)
  ) give_up_timers (
      .clk       (polar_clk),
      .rst_n     (rst_n),
      .unit_start(unit_start),
      .arm       (valid_reg),
      .arm_slot  (slot_reg),
      .take      (probe),
      .due       (probe_due),
      .due_slot  (probe_slot)
  );

  wire [POLAR_SIDE_W-1:0] token_side = probe ? {2'b10, 32'd0, {BMCD_TAG_W{1'b0}}, probe_slot} :
      {1'b0, stream_marker, polar_body, tag_reg, slot_reg};

  // Angle and magnitude of each symbol
  wire polar_valid;
  wire [15:0] polar_angle;
  wire [16:0] polar_magnitude;
  wire [POLAR_SIDE_W-1:0] polar_side;

  bmcd_cordic #(
      .IN_W  (16),
      .SIDE_W(POLAR_SIDE_W)
  ) polar_cordic (
      .clk        (polar_clk),
      .rst_n      (rst_n),
      .s_valid    (polar_start),
      .s_x        (data_reg[15:0]),
      .s_y        (data_reg[31:16]),
      .s_side     (token_side),
      .m_valid    (polar_valid),
      .m_angle    (polar_angle),
      .m_magnitude(polar_magnitude),
      .m_side     (polar_side)
  );

  wire [15:0] angle_rounded = polar_angle + 16'd8;
  wire polar_probe = polar_side[POLAR_SIDE_W-1];
  wire polar_marker = polar_side[POLAR_SIDE_W-2];
  wire [31:0] polar_side_body = polar_side[6+BMCD_TAG_W+:32];
  wire        [           31:0] front_body = polar_marker ? polar_side_body : {
    3'd0, polar_side_body[1:0], polar_magnitude[16:2], angle_rounded[15:4]
  };

  // Window and sums
  wire token_valid;
  wire [5:0] token_slot;
  wire [11:0] token_angle;
  wire [14:0] token_magnitude;
  wire token_eight;
  wire token_first;
  wire token_last;
  wire token_saturated;
  wire token_coef;
  wire signed [16:0] token_sum_x;
  wire signed [16:0] token_sum_y;
  wire token_erase;
  wire desc_valid;
  wire [BMCD_DESC_W-1:0] front_desc;
  wire front_overrun;
  wire crowded;

  bmcd_vv_front #(
      .LANE_BIT(LANE_BIT)
  ) front (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_half_window(cfg_half_window),
      .s_valid        (polar_valid),
      .s_marker       (polar_marker),
      .s_probe        (polar_probe),
      .s_slot         (polar_side[5:0]),
      .s_tag          (polar_side[6+:BMCD_TAG_W]),
      .s_body         (front_body),
      .m_valid        (token_valid),
      .m_slot         (token_slot),
      .m_angle        (token_angle),
      .m_magnitude    (token_magnitude),
      .m_eight        (token_eight),
      .m_first        (token_first),
      .m_last         (token_last),
      .m_saturated    (token_saturated),
      .m_coef_error   (token_coef),
      .m_sum_x        (token_sum_x),
      .m_sum_y        (token_sum_y),
      .m_erase        (token_erase),
      .m_desc_valid   (desc_valid),
      .m_desc         (front_desc),
      .started        (started),
      .missed         (missed),
      .crowded        (crowded),
      .idle           (front_idle),
      .overrun        (front_overrun)
  );

  // Decisions and burst values
  wire        result_valid;
  wire        result_erase;
  wire [ 5:0] result_slot;
  wire        result_eight;
  wire        result_first;
  wire        result_last;
  wire [31:0] result_current;
  wire [31:0] result_previous;
  wire [ 2:0] result_decision;
  wire [ 7:0] result_esn0;
  wire [ 8:0] result_marked;
  wire        result_coef;

  bmcd_vv_back #(
      .LANE_BIT(LANE_BIT)
  ) back (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (token_valid),
      .s_erase     (token_erase),
      .s_slot      (token_slot),
      .s_angle     (token_angle),
      .s_magnitude (token_magnitude),
      .s_eight     (token_eight),
      .s_first     (token_first),
      .s_last      (token_last),
      .s_saturated (token_saturated),
      .s_coef_error(token_coef),
      .s_sum_x     (token_sum_x),
      .s_sum_y     (token_sum_y),
      .m_valid     (result_valid),
      .m_erase     (result_erase),
      .m_slot      (result_slot),
      .m_eight     (result_eight),
      .m_first     (result_first),
      .m_last      (result_last),
      .m_current   (result_current),
      .m_previous  (result_previous),
      .m_decision  (result_decision),
      .m_esn0      (result_esn0),
      .m_marked    (result_marked),
      .m_coef_error(result_coef)
  );

  // Queues in front of the output
  wire                   queue_clk;
  wire [   BUNDLE_W-1:0] bundle;
  wire                   bundle_empty;
  wire                   bundle_full;
  reg                    bundle_pop;
  wire [BMCD_DESC_W-1:0] desc_head;
  wire                   desc_empty;
  wire                   desc_full;
  reg                    desc_pop;
  wire [    ERASE_W-1:0] erase_head;
  wire                   erase_empty;
  wire                   erase_full;
  reg                    erase_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            4:0] bundle_count;
  wire [            4:0] desc_count;
  wire [            2:0] erase_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bmcd_fifo #(
      .WIDTH(BUNDLE_W),
      .DEPTH(16)
  ) bundle_fifo (
      .clk(queue_clk),
      .rst_n(rst_n),
      .push(result_valid | result_erase),
      .push_data({
        result_erase,
        result_coef,
        result_marked,
        result_esn0,
        result_decision,
        result_previous,
        result_current,
        result_last,
        result_first,
        result_eight,
        result_slot
      }),
      .pop(bundle_pop),
      .head(bundle),
      .empty(bundle_empty),
      .full(bundle_full),
      .count(bundle_count)
  );

  bmcd_fifo #(
      .WIDTH(BMCD_DESC_W),
      .DEPTH(16)
  ) desc_fifo (
      .clk      (queue_clk),
      .rst_n    (rst_n),
      .push     (desc_valid),
      .push_data(front_desc),
      .pop      (desc_pop),
      .head     (desc_head),
      .empty    (desc_empty),
      .full     (desc_full),
      .count    (desc_count)
  );

  bmcd_fifo #(
      .WIDTH(ERASE_W),
      .DEPTH(4)
  ) erase_fifo (
      .clk      (queue_clk),
      .rst_n    (rst_n),
      .push     (erase_marker),
      .push_data({desc_reg, slot_reg}),
      .pop      (erase_pop),
      .head     (erase_head),
      .empty    (erase_empty),
      .full     (erase_full),
      .count    (erase_count)
  );

  // Overflow of any queue, watched by the checker
  wire overrun = front_overrun | ((result_valid | result_erase) & bundle_full) | (desc_valid & desc_full)
      | (erase_marker & erase_full);

  // Serialize open, symbol, close and erase beats
  wire [5:0] bundle_slot = bundle[5:0];
  wire bundle_eight = bundle[6];
  wire bundle_first = bundle[7];
  wire bundle_last = bundle[8];
  wire [31:0] bundle_current = bundle[9+:32];
  wire [31:0] bundle_previous = bundle[41+:32];
  wire [2:0] bundle_decision = bundle[73+:3];
  wire [7:0] bundle_esn0 = bundle[76+:8];
  wire [8:0] bundle_marked = bundle[84+:9];
  wire bundle_coef = bundle[93];
  wire bundle_erase = bundle[94];
  wire [1:0] bundle_modulation = bundle_eight ? BMCD_MOD_8PSK : BMCD_MOD_QPSK;

  reg closing_reg;
  reg beat;
  reg [1:0] beat_kind;

  always @(*) begin
    beat       = 1'b0;
    beat_kind  = KIND_SYMBOL;
    bundle_pop = 1'b0;
    desc_pop   = 1'b0;
    erase_pop  = 1'b0;
    if (!closing_reg && !erase_empty) begin
      beat      = 1'b1;
      beat_kind = KIND_ERASE;
      erase_pop = 1'b1;
    end else if (closing_reg) begin
      beat       = 1'b1;
      beat_kind  = KIND_CLOSE;
      bundle_pop = 1'b1;
    end else if (!bundle_empty && bundle_erase) begin
      beat       = 1'b1;
      beat_kind  = KIND_ERASE;
      bundle_pop = 1'b1;
      desc_pop   = 1'b1;
    end else if (!bundle_empty) begin
      beat       = 1'b1;
      bundle_pop = ~bundle_last;
      if (bundle_first) begin
        beat_kind = KIND_OPEN;
        desc_pop  = 1'b1;
      end
    end
  end

  assign erased = beat & (beat_kind == KIND_ERASE);

  // Clock the queues and the beat fields only when a beat or a push comes
  wire queue_enable = ~rst_n | result_valid | result_erase | desc_valid | erase_marker | beat;

  bmcd_clock_gate queue_gate (
      .clk        (clk),
      .enable     (queue_enable),
      .test_enable(1'b0),
      .gated_clk  (queue_clk)
  );

  // Erase beats from the queue or from the front, in the order chosen above
  wire ordered_erase = beat & (beat_kind == KIND_ERASE) & ~erase_pop;
  wire [BMCD_DESC_W-1:0] erase_desc = erase_pop ? erase_head[6+:BMCD_DESC_W] : desc_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      closing_reg <= 1'b0;
      m_valid     <= 1'b0;
    end else begin
      m_valid <= beat;
      if (closing_reg) begin
        closing_reg <= 1'b0;
      end else if (erase_empty && !bundle_empty && bundle_last && !bundle_erase) begin
        closing_reg <= 1'b1;
      end
    end
  end

  always @(posedge queue_clk) begin
    if (beat) begin
      m_kind <= beat_kind;
      if (erase_pop) begin
        m_slot <= erase_head[5:0];
      end else if (ordered_erase) begin
        m_slot <= desc_head[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
      end else begin
        m_slot <= bundle_slot;
      end
      m_modulation <= (beat_kind == KIND_ERASE) ? 2'd0 : bundle_modulation;
      m_current    <= (beat_kind == KIND_SYMBOL) ? bundle_current : 32'd0;
      m_previous   <= (beat_kind == KIND_SYMBOL) ? bundle_previous : 32'd0;
      m_decision   <= (beat_kind == KIND_SYMBOL) ? bundle_decision : 3'd0;
      m_last       <= (beat_kind == KIND_SYMBOL) & bundle_last;
      m_esn0       <= (beat_kind == KIND_CLOSE) ? bundle_esn0 : 8'd0;
      m_marked     <= (beat_kind == KIND_CLOSE) ? bundle_marked : 9'd0;
      m_coef_error <= (beat_kind == KIND_CLOSE) & bundle_coef;
      case (beat_kind)
        KIND_OPEN: m_desc <= desc_head;
        KIND_ERASE: m_desc <= erase_desc;
        default: m_desc <= {BMCD_DESC_W{1'b0}};
      endcase
    end
  end

  // Bits the lane does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{angle_rounded[3:0], polar_magnitude[1:0], overrun, crowded, desc_empty};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
