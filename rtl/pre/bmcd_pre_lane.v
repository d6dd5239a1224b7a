// Preamble demodulator lane

module bmcd_pre_lane #(
    parameter integer LANE_BIT = 5,
    parameter integer LANE     = 0,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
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
  localparam integer ENTRY_W = 1 + 6 + 2 + 90;
  localparam integer JOB_SIDE_W = 12;
  localparam integer BUNDLE_W = 95;
  localparam integer ERASE_W = 6 + BMCD_DESC_W;
  localparam integer SILENCE_UNITS = 16;

  // Register the post lane
  wire                   intake_clk;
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

  always @(posedge intake_clk) begin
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
  wire [BMCD_DESC_FLAGS_W-1:0] flags = desc_reg[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
  wire data_marker = valid_reg & marker_reg & (desc_reg[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] == BMCD_TYPE_DATA);
  wire erase_flag = flags[BMCD_FLAG_PLAN_ERROR] | flags[BMCD_FLAG_ERASE];
  wire plan_error_marker = valid_reg & marker_reg & flags[BMCD_FLAG_PLAN_ERROR];
  wire erase_marker = (data_marker & erase_flag) | plan_error_marker;
  wire queued_marker = data_marker & ~erase_flag;
  wire on_sample = valid_reg & ~marker_reg & on_time_reg;
  wire off_sample = valid_reg & ~marker_reg & ~on_time_reg;

  // Pair each on-time sample with the sample after it
  reg held_reg;
  reg [5:0] held_slot_reg;
  reg [BMCD_TAG_W-1:0] held_tag_reg;
  reg [31:0] held_data_reg;
  reg [1:0] held_marks_reg;
  reg stash_reg;
  reg [5:0] stash_slot_reg;
  reg [BMCD_DESC_W-1:0] stash_desc_reg;

  wire completes = held_reg & off_sample & (slot_reg == held_slot_reg);
  wire flush = held_reg & ~completes & (on_sample | queued_marker);
  wire pair_push = completes | flush;
  wire marker_now = queued_marker & ~flush & ~stash_reg;
  wire stash_push = stash_reg & ~pair_push;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg  <= 1'b0;
      stash_reg <= 1'b0;
    end else begin
      if (on_sample) begin
        held_reg <= 1'b1;
      end else if (completes) begin
        held_reg <= 1'b0;
      end else if (flush) begin
        held_reg <= 1'b0;
      end
      if (queued_marker && (flush || stash_reg)) begin
        stash_reg <= 1'b1;
      end else if (stash_push) begin
        stash_reg <= 1'b0;
      end
    end
  end

  always @(posedge intake_clk) begin
    if (on_sample) begin
      held_slot_reg  <= slot_reg;
      held_tag_reg   <= tag_reg;
      held_data_reg  <= data_reg;
      held_marks_reg <= {coef_reg, saturated_reg};
    end
    if (queued_marker && (flush || stash_reg)) begin
      stash_slot_reg <= slot_reg;
      stash_desc_reg <= desc_reg;
    end
  end

  // Silence timers, one per slot
  // Every beat of a slot restarts its timer, which counts time-base units.
  // When it runs out a probe token takes a free input cycle and ends the
  // slot's open and pending bursts. The probe also waits while a sample waits
  // for its partner, so it never overtakes a pair of its slot. Probes are kept
  // PROBE_GAP cycles apart, so a lane whose slots fall silent together never
  // fills its queue with them.
  localparam integer PROBE_GAP = 64;
  wire probe_due;
  wire [5:0] probe_slot;
  reg [5:0] probe_wait_reg;
  wire probe = probe_due & ~valid_reg & ~held_reg & ~stash_reg & (probe_wait_reg == 6'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_wait_reg <= 6'd0;
    end else if (probe) begin
      probe_wait_reg <= PROBE_GAP[5:0] - 6'd1;
    end else if (probe_wait_reg != 6'd0) begin
      probe_wait_reg <= probe_wait_reg - 6'd1;
    end
  end

  // Clock the input register, the pairing and the timers only for beats
  // The cycle after a beat pairs it and arms its slot's timer, and unit
  // starts age the armed timers.
  wire intake_enable = ~rst_n | s_valid | valid_reg | probe | unit_start;

  bmcd_clock_gate intake_gate (
      .clk        (clk),
      .enable     (intake_enable),
      .test_enable(1'b0),
      .gated_clk  (intake_clk)
  );

  bmcd_give_up_timers #(
      .UNITS   (SILENCE_UNITS),
      .LANE_BIT(LANE_BIT),
      .LANE    (LANE)
  ) silence_timers (
      .clk       (intake_clk),
      .rst_n     (rst_n),
      .unit_start(unit_start),
      .arm       (valid_reg),
      .arm_slot  (slot_reg),
      .take      (probe),
      .due       (probe_due),
      .due_slot  (probe_slot)
  );

  // Queue pairs, markers and probes in arrival order
  reg  [ENTRY_W-1:0] entry;
  wire               entry_push = pair_push | marker_now | stash_push | probe;
  wire [       31:0] partner = completes ? data_reg : 32'd0;

  always @(*) begin
    if (probe) begin
      entry = {1'b1, 21'd0, {BMCD_DESC_W{1'b0}}, 2'b00, probe_slot, 1'b1};
    end else if (pair_push) begin
      entry = {held_data_reg, partner, held_tag_reg, held_marks_reg, held_slot_reg, 1'b0};
    end else if (stash_push) begin
      entry = {22'd0, stash_desc_reg, 2'b00, stash_slot_reg, 1'b1};
    end else begin
      entry = {22'd0, desc_reg, 2'b00, slot_reg, 1'b1};
    end
  end

  wire [ENTRY_W-1:0] queue_head;
  wire               queue_empty;
  wire               queue_full;
  wire               queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        4:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clock the queue only for a push or a pop
  wire               entry_clk;
  wire               entry_enable = ~rst_n | entry_push | queue_pop;

  bmcd_clock_gate entry_gate (
      .clk        (clk),
      .enable     (entry_enable),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
  );

  bmcd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(16)
  ) queue (
      .clk      (entry_clk),
      .rst_n    (rst_n),
      .push     (entry_push),
      .push_data(entry),
      .pop      (queue_pop),
      .head     (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // Timing fraction and unique-word phase per slot
  wire        job_valid;
  wire        job_unique;
  wire [ 5:0] job_slot;
  wire [87:0] job_vector;
  wire [ 4:0] fraction_index;
  wire [ 8:0] fraction;
  wire [ 4:0] phase_index;
  wire [15:0] start_phase;
  wire        phase_stale;
  wire        back_take;

  bmcd_pre_burst #(
      .LANE_BIT(LANE_BIT)
  ) burst (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (job_valid),
      .s_unique      (job_unique),
      .s_slot        (job_slot),
      .s_vector      (job_vector),
      .fraction_index(fraction_index),
      .fraction      (fraction),
      .phase_index   (phase_index),
      .phase_take    (back_take),
      .start_phase   (start_phase),
      .phase_stale   (phase_stale)
  );

  // Pairs, tone sums, correlator and interpolation jobs
  wire                   point_valid;
  wire                   point_erase;
  wire [            5:0] point_slot;
  wire [          127:0] point_samples;
  wire [            7:0] point_mu;
  wire                   point_first;
  wire                   point_last;
  wire                   point_eight;
  wire [            1:0] point_marks;
  wire                   open_valid;
  wire [BMCD_DESC_W-1:0] open_desc;
  wire                   front_overrun;

  bmcd_pre_front #(
      .LANE_BIT(LANE_BIT)
  ) front (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_empty       (queue_empty),
      .s_entry       (queue_head),
      .s_pop         (queue_pop),
      .fraction_index(fraction_index),
      .fraction      (fraction),
      .m_job_valid   (job_valid),
      .m_job_unique  (job_unique),
      .m_job_slot    (job_slot),
      .m_job_vector  (job_vector),
      .m_valid       (point_valid),
      .m_erase       (point_erase),
      .m_slot        (point_slot),
      .m_samples     (point_samples),
      .m_mu          (point_mu),
      .m_first       (point_first),
      .m_last        (point_last),
      .m_eight       (point_eight),
      .m_marks       (point_marks),
      .m_open_valid  (open_valid),
      .m_open_desc   (open_desc),
      .started       (started),
      .missed        (missed),
      .overrun       (front_overrun)
  );

  // Interpolate the data symbols
  wire                  farrow_valid;
  wire [          31:0] farrow_data;
  wire [JOB_SIDE_W-1:0] farrow_side;

  bmcd_pre_farrow #(
      .SIDE_W(JOB_SIDE_W)
  ) farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (point_valid),
      .s_samples(point_samples),
      .s_mu     (point_mu),
      .s_side   ({point_erase, point_marks, point_eight, point_last, point_first, point_slot}),
      .m_valid  (farrow_valid),
      .m_data   (farrow_data),
      .m_side   (farrow_side)
  );

  // Angle, phase loop, decisions and burst values
  wire        result_valid;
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
  wire        result_erase;

  bmcd_pre_back #(
      .LANE_BIT(LANE_BIT)
  ) back (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (farrow_valid),
      .s_data      (farrow_data),
      .s_slot      (farrow_side[5:0]),
      .s_first     (farrow_side[6]),
      .s_last      (farrow_side[7]),
      .s_eight     (farrow_side[8]),
      .s_saturated (farrow_side[9]),
      .s_coef_error(farrow_side[10]),
      .s_erase     (farrow_side[11]),
      .phase_index (phase_index),
      .phase_take  (back_take),
      .start_phase (start_phase),
      .m_valid     (result_valid),
      .m_slot      (result_slot),
      .m_eight     (result_eight),
      .m_first     (result_first),
      .m_last      (result_last),
      .m_current   (result_current),
      .m_previous  (result_previous),
      .m_decision  (result_decision),
      .m_esn0      (result_esn0),
      .m_marked    (result_marked),
      .m_coef_error(result_coef),
      .m_erase     (result_erase)
  );

  // Queues in front of the output
  wire                   output_clk;
  wire [   BUNDLE_W-1:0] bundle;
  wire                   bundle_empty;
  wire                   bundle_full;
  reg                    bundle_pop;
  wire [BMCD_DESC_W-1:0] open_head;
  wire                   open_empty;
  wire                   open_full;
  reg                    open_pop;
  wire [    ERASE_W-1:0] erase_head;
  wire                   erase_empty;
  wire                   erase_full;
  reg                    erase_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            4:0] bundle_count;
  wire [            3:0] open_count;
  wire [            2:0] erase_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bmcd_fifo #(
      .WIDTH(BUNDLE_W),
      .DEPTH(16)
  ) bundle_fifo (
      .clk(output_clk),
      .rst_n(rst_n),
      .push(result_valid),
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
      .DEPTH(8)
  ) open_fifo (
      .clk      (output_clk),
      .rst_n    (rst_n),
      .push     (open_valid),
      .push_data(open_desc),
      .pop      (open_pop),
      .head     (open_head),
      .empty    (open_empty),
      .full     (open_full),
      .count    (open_count)
  );

  bmcd_fifo #(
      .WIDTH(ERASE_W),
      .DEPTH(4)
  ) erase_fifo (
      .clk      (output_clk),
      .rst_n    (rst_n),
      .push     (erase_marker),
      .push_data({desc_reg, slot_reg}),
      .pop      (erase_pop),
      .head     (erase_head),
      .empty    (erase_empty),
      .full     (erase_full),
      .count    (erase_count)
  );

  // Any lost item, watched by the checker
  wire overrun = front_overrun | (entry_push & queue_full) | (result_valid & bundle_full)
      | (open_valid & open_full) | (erase_marker & erase_full) | (queued_marker & stash_reg & flush)
      | phase_stale;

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
    open_pop   = 1'b0;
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
      open_pop   = 1'b1;
    end else if (!bundle_empty) begin
      beat       = 1'b1;
      bundle_pop = ~bundle_last;
      if (bundle_first) begin
        beat_kind = KIND_OPEN;
        open_pop  = 1'b1;
      end
    end
  end

  assign erased = beat & (beat_kind == KIND_ERASE);

  // Clock the queues and the beat fields only when a beat or a push comes
  wire output_enable = ~rst_n | result_valid | open_valid | erase_marker | beat;

  bmcd_clock_gate output_gate (
      .clk        (clk),
      .enable     (output_enable),
      .test_enable(1'b0),
      .gated_clk  (output_clk)
  );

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

  always @(posedge output_clk) begin
    if (beat) begin
      m_kind       <= beat_kind;
      m_slot       <= erase_pop ? erase_head[5:0] : bundle_slot;
      m_modulation <= (beat_kind == KIND_ERASE) ? 2'd0 : bundle_modulation;
      m_current    <= (beat_kind == KIND_SYMBOL) ? bundle_current : 32'd0;
      m_previous   <= (beat_kind == KIND_SYMBOL) ? bundle_previous : 32'd0;
      m_decision   <= (beat_kind == KIND_SYMBOL) ? bundle_decision : 3'd0;
      m_last       <= (beat_kind == KIND_SYMBOL) & bundle_last;
      m_esn0       <= (beat_kind == KIND_CLOSE) ? bundle_esn0 : 8'd0;
      m_marked     <= (beat_kind == KIND_CLOSE) ? bundle_marked : 9'd0;
      m_coef_error <= (beat_kind == KIND_CLOSE) & bundle_coef;
      case (beat_kind)
        KIND_OPEN: m_desc <= open_head;
        KIND_ERASE: m_desc <= erase_pop ? erase_head[6+:BMCD_DESC_W] : open_head;
        default: m_desc <= {BMCD_DESC_W{1'b0}};
      endcase
    end
  end

  // Bits the lane does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{overrun, open_empty};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
