// Timing monitors

module bmcd_tmon #(
    parameter integer DESC_W = 68
) (
    clk,
    rst_n,
    s0_valid,
    s0_marker,
    s0_slot,
    s0_tag,
    s0_rate,
    s0_on_time,
    s0_data,
    s0_saturated,
    s0_coef_error,
    s0_desc,
    s1_valid,
    s1_marker,
    s1_slot,
    s1_tag,
    s1_rate,
    s1_on_time,
    s1_data,
    s1_saturated,
    s1_coef_error,
    s1_desc,
    frame_relock,
    frame_lengths,
    cfg_signal_level,
    cfg_uw_threshold,
    m_meas_valid,
    m_meas_type,
    m_meas_cause,
    m_meas_outside,
    m_meas_terminal,
    m_meas_frame,
    m_meas_slot,
    m_meas_time_slot,
    m_meas_offset,
    m_meas_fraction,
    m_meas_frequency,
    stat_clear_measured,
    stat_clear_no_monitor,
    stat_clear_no_signal,
    stat_clear_outside,
    stat_clear_lost,
    stat_measured,
    stat_no_monitor,
    stat_no_signal,
    stat_outside,
    stat_lost
);

  `include "bmcd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s0_valid;
  input wire s0_marker;
  input wire [BMCD_SLOT_W-1:0] s0_slot;
  input wire [BMCD_TAG_W-1:0] s0_tag;
  input wire [BMCD_RATE_W-1:0] s0_rate;
  input wire s0_on_time;
  input wire [2*BMCD_SAMPLE_W-1:0] s0_data;
  input wire s0_saturated;
  input wire s0_coef_error;
  input wire [DESC_W-1:0] s0_desc;
  input wire s1_valid;
  input wire s1_marker;
  input wire [BMCD_SLOT_W-1:0] s1_slot;
  input wire [BMCD_TAG_W-1:0] s1_tag;
  input wire [BMCD_RATE_W-1:0] s1_rate;
  input wire s1_on_time;
  input wire [2*BMCD_SAMPLE_W-1:0] s1_data;
  input wire s1_saturated;
  input wire s1_coef_error;
  input wire [DESC_W-1:0] s1_desc;
  input wire frame_relock;
  input wire [BMCD_LENGTHS_W-1:0] frame_lengths;
  input wire [BMCD_SIGNAL_LEVEL_W-1:0] cfg_signal_level;
  input wire [BMCD_UW_THRESHOLD_W-1:0] cfg_uw_threshold;
  output reg m_meas_valid;
  output reg [BMCD_TYPE_W-1:0] m_meas_type;
  output reg [BMCD_CAUSE_W-1:0] m_meas_cause;
  output reg m_meas_outside;
  output reg [BMCD_TERMINAL_W-1:0] m_meas_terminal;
  output reg [BMCD_FRAME_W-1:0] m_meas_frame;
  output reg [BMCD_SLOT_W-1:0] m_meas_slot;
  output reg [BMCD_TS_W-1:0] m_meas_time_slot;
  output reg [BMCD_OFFSET_W-1:0] m_meas_offset;
  output reg [BMCD_FRACTION_W-1:0] m_meas_fraction;
  output reg [BMCD_MEAS_FREQ_W-1:0] m_meas_frequency;
  input wire stat_clear_measured;
  input wire stat_clear_no_monitor;
  input wire stat_clear_no_signal;
  input wire stat_clear_outside;
  input wire stat_clear_lost;
  output wire [BMCD_STAT_W-1:0] stat_measured;
  output wire [BMCD_STAT_W-1:0] stat_no_monitor;
  output wire [BMCD_STAT_W-1:0] stat_no_signal;
  output wire [BMCD_STAT_W-1:0] stat_outside;
  output wire [BMCD_STAT_W-1:0] stat_lost;

  localparam integer CONTEXTS = BMCD_CONTEXTS;
  localparam integer DATA_W = 2 * BMCD_SAMPLE_W;
  localparam integer EO_W = 24;
  localparam integer WINDOW_INDEX_W = 6;
  localparam integer MISS_DEPTH = 64;
  localparam integer MISS_COUNT_W = $clog2(MISS_DEPTH + 1);
  localparam integer MISS_SPACING = 4;

  // Register the lanes
  reg [1:0] beat_valid_reg;
  reg       relock_reg;

  // Lane fields, clocked only for the beats taken further down
  localparam integer FIELDS_W = 2 + BMCD_SLOT_W + BMCD_TAG_W + BMCD_RATE_W + DATA_W + DESC_W;

  wire lane0_clk;
  wire lane1_clk;
  reg [FIELDS_W-1:0] lane0_fields_reg;
  reg [FIELDS_W-1:0] lane1_fields_reg;

  always @(posedge lane0_clk) begin
    lane0_fields_reg <= {s0_desc, s0_data, s0_on_time, s0_rate, s0_tag, s0_slot, s0_marker};
  end

  always @(posedge lane1_clk) begin
    lane1_fields_reg <= {s1_desc, s1_data, s1_on_time, s1_rate, s1_tag, s1_slot, s1_marker};
  end

  wire [              1:0] beat_marker;
  wire [2*BMCD_SLOT_W-1:0] beat_slot;
  wire [ 2*BMCD_TAG_W-1:0] beat_tag;
  wire [2*BMCD_RATE_W-1:0] beat_rate;
  wire [              1:0] beat_on_time;
  wire [     2*DATA_W-1:0] beat_data;
  wire [     2*DESC_W-1:0] beat_desc;

  assign {beat_desc[0+:DESC_W], beat_data[0+:DATA_W], beat_on_time[0], beat_rate[0+:BMCD_RATE_W],
          beat_tag[0+:BMCD_TAG_W], beat_slot[0+:BMCD_SLOT_W], beat_marker[0]} = lane0_fields_reg;
  assign {beat_desc[DESC_W+:DESC_W], beat_data[DATA_W+:DATA_W], beat_on_time[1],
          beat_rate[BMCD_RATE_W+:BMCD_RATE_W], beat_tag[BMCD_TAG_W+:BMCD_TAG_W],
          beat_slot[BMCD_SLOT_W+:BMCD_SLOT_W], beat_marker[1]} = lane1_fields_reg;

  // Classify markers
  wire    [      CONTEXTS-1:0] busy;
  wire    [      CONTEXTS-1:0] free = ~busy;
  reg     [               1:0] monitor_marker;
  reg     [               1:0] abort_marker;
  reg     [               1:0] erased_marker;
  reg     [  BMCD_CAUSE_W-1:0] erased_cause    [0:1];
  reg     [   BMCD_MISS_W-1:0] miss_record     [0:1];
  reg     [2*BMCD_FRAME_W-1:0] abort_frame;
  reg     [   2*BMCD_TS_W-1:0] abort_time_slot;

  integer                      lane;

  // A marker with RELOCK alone aborts the burst it names, if a context still holds it
  /* verilator lint_off UNUSEDSIGNAL */
  always @(*) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin : classify
      reg [DESC_W-1:0] desc;
      reg [BMCD_TYPE_W-1:0] kind;
      reg [BMCD_DESC_FLAGS_W-1:0] flags;
      reg monitor;
      desc = beat_desc[lane*DESC_W+:DESC_W];
      kind = desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
      flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
      monitor = beat_valid_reg[lane] && beat_marker[lane] &&
                (kind == BMCD_TYPE_SYNC || kind == BMCD_TYPE_ACQ);
      abort_marker[lane] = monitor && flags[BMCD_FLAG_RELOCK] && !flags[BMCD_FLAG_ERASE] &&
                           !flags[BMCD_FLAG_PLAN_ERROR];
      monitor_marker[lane] = monitor && !abort_marker[lane];
      erased_marker[lane] = flags[BMCD_FLAG_PLAN_ERROR] || flags[BMCD_FLAG_RELOCK] ||
                            flags[BMCD_FLAG_ERASE];
      erased_cause[lane] = (!flags[BMCD_FLAG_PLAN_ERROR] && flags[BMCD_FLAG_RELOCK]) ?
                           BMCD_CAUSE_RELOCK : BMCD_CAUSE_PLAN_ERROR;
      miss_record[lane] = {
        kind,
        erased_marker[lane] ? erased_cause[lane] : BMCD_CAUSE_NO_MONITOR,
        desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W],
        desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
        desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W],
        desc[BMCD_DESC_TS_LSB+:BMCD_TS_W]
      };
      abort_frame[lane*BMCD_FRAME_W+:BMCD_FRAME_W] = desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
      abort_time_slot[lane*BMCD_TS_W+:BMCD_TS_W] = desc[BMCD_DESC_TS_LSB+:BMCD_TS_W];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Give each lane the lowest free context, lane 0 first
  localparam integer ORDER_MASK_W = CONTEXTS;

  `include "bmcd_order.vh"

  wire want0 = monitor_marker[0] && !erased_marker[0];
  wire want1 = monitor_marker[1] && !erased_marker[1];
  wire [CONTEXTS:0] pick0 = lowest_one_hot(free);
  wire [CONTEXTS-1:0] load0 = want0 ? pick0[CONTEXTS-1:0] : {CONTEXTS{1'b0}};
  wire [CONTEXTS:0] pick1 = lowest_one_hot(free & ~load0);
  wire [CONTEXTS-1:0] load1 = want1 ? pick1[CONTEXTS-1:0] : {CONTEXTS{1'b0}};
  wire [CONTEXTS-1:0] load = load0 | load1;
  wire starved0 = want0 && !pick0[CONTEXTS];
  wire starved1 = want1 && !pick1[CONTEXTS];

  // Take markers always and samples only while a context is open or being loaded. Between
  // bursts the lane fields then hold, and so does the logic of every context behind them.
  wire lane_open = (|busy) | (|load);
  wire take0 = s0_valid && (s0_marker || lane_open);
  wire take1 = s1_valid && (s1_marker || lane_open);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 2'b00;
      relock_reg     <= 1'b0;
    end else begin
      beat_valid_reg <= {take1, take0};
      relock_reg     <= frame_relock;
    end
  end

  bmcd_clock_gate lane0_gate (
      .clk        (clk),
      .enable     (take0),
      .test_enable(1'b0),
      .gated_clk  (lane0_clk)
  );

  bmcd_clock_gate lane1_gate (
      .clk        (clk),
      .enable     (take1),
      .test_enable(1'b0),
      .gated_clk  (lane1_clk)
  );

  // Queue the misses that need no context
  wire miss_request0 = (monitor_marker[0] && erased_marker[0]) || starved0;
  wire miss_request1 = (monitor_marker[1] && erased_marker[1]) || starved1;
  wire [BMCD_MISS_W-1:0] miss_head;
  wire miss_empty;
  wire [MISS_COUNT_W-1:0] miss_count;
  wire miss_pop;
  wire miss_overrun;
  wire [MISS_COUNT_W-1:0] miss_room = MISS_DEPTH[MISS_COUNT_W-1:0] - miss_count;
  wire miss_push0 = miss_request0 && (miss_room != {MISS_COUNT_W{1'b0}});
  wire miss_push1 = miss_request1 && (miss_room > {{(MISS_COUNT_W - 1) {1'b0}}, miss_push0});
  wire [1:0] miss_lost = {1'b0, miss_request0 && !miss_push0} +
                         {1'b0, miss_request1 && !miss_push1};

  // Clock the miss queue only when it changes
  wire miss_clk;

  bmcd_clock_gate miss_gate (
      .clk        (clk),
      .enable     (~rst_n | miss_push0 | miss_push1 | miss_pop),
      .test_enable(1'b0),
      .gated_clk  (miss_clk)
  );

  bmcd_fifo2 #(
      .WIDTH(BMCD_MISS_W),
      .DEPTH(MISS_DEPTH)
  ) miss_queue (
      .clk       (miss_clk),
      .rst_n     (rst_n),
      .push0     (miss_push0),
      .push0_data(miss_record[0]),
      .push1     (miss_push1),
      .push1_data(miss_record[1]),
      .pop       (miss_pop),
      .head      (miss_head),
      .empty     (miss_empty),
      .count     (miss_count),
      .overrun   (miss_overrun)
  );

  // Contexts
  wire [                CONTEXTS-1:0] done;
  wire [                CONTEXTS-1:0] aborted;
  wire [                CONTEXTS-1:0] too_short;
  wire [                CONTEXTS-1:0] acquisition;
  wire [                CONTEXTS-1:0] context_lane;
  wire [BMCD_MEASURED_W*CONTEXTS-1:0] measured;
  wire [BMCD_TERMINAL_W*CONTEXTS-1:0] terminal;
  wire [   BMCD_FRAME_W*CONTEXTS-1:0] frame;
  wire [    BMCD_SLOT_W*CONTEXTS-1:0] slot;
  wire [      BMCD_TS_W*CONTEXTS-1:0] time_slot;
  wire [         8*EO_W*CONTEXTS-1:0] sums;
  wire [                CONTEXTS-1:0] correlate;
  wire [ WINDOW_INDEX_W*CONTEXTS-1:0] correlate_index;
  wire [         DATA_W*CONTEXTS-1:0] correlate_data;
  reg  [                CONTEXTS-1:0] free_context;

  genvar context_index;
  generate
    for (
        context_index = 0; context_index < CONTEXTS; context_index = context_index + 1
    ) begin : g_context
      wire from_lane1 = load1[context_index];

      bmcd_tmon_context #(
          .DESC_W(DESC_W),
          .EO_W  (EO_W)
      ) monitor (
          .clk(clk),
          .rst_n(rst_n),
          .frame_lengths(frame_lengths),
          .load(load[context_index]),
          .load_tag(beat_tag[from_lane1*BMCD_TAG_W+:BMCD_TAG_W]),
          .load_rate(beat_rate[from_lane1*BMCD_RATE_W+:BMCD_RATE_W]),
          .load_desc(beat_desc[from_lane1*DESC_W+:DESC_W]),
          .free_context(free_context[context_index]),
          .relock(relock_reg),
          .abort_marker(abort_marker),
          .abort_frame(abort_frame),
          .abort_time_slot(abort_time_slot),
          .beat_valid(beat_valid_reg),
          .beat_marker(beat_marker),
          .beat_slot(beat_slot),
          .beat_tag(beat_tag),
          .beat_data(beat_data),
          .beat_on_time(beat_on_time),
          .busy(busy[context_index]),
          .done(done[context_index]),
          .aborted(aborted[context_index]),
          .too_short(too_short[context_index]),
          .acquisition(acquisition[context_index]),
          .lane(context_lane[context_index]),
          .measured(measured[context_index*BMCD_MEASURED_W+:BMCD_MEASURED_W]),
          .terminal(terminal[context_index*BMCD_TERMINAL_W+:BMCD_TERMINAL_W]),
          .frame(frame[context_index*BMCD_FRAME_W+:BMCD_FRAME_W]),
          .slot(slot[context_index*BMCD_SLOT_W+:BMCD_SLOT_W]),
          .time_slot(time_slot[context_index*BMCD_TS_W+:BMCD_TS_W]),
          .sums(sums[context_index*8*EO_W+:8*EO_W]),
          .correlate(correlate[context_index]),
          .correlate_index(correlate_index[context_index*WINDOW_INDEX_W+:WINDOW_INDEX_W]),
          .correlate_data(correlate_data[context_index*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // Schedule closed contexts through the CORDIC
  wire                        result_valid;
  wire [  BMCD_CONTEXT_W-1:0] result_context;
  wire [    BMCD_CAUSE_W-1:0] result_cause;
  wire                        result_outside;
  wire [   BMCD_OFFSET_W-1:0] result_offset;
  wire [ BMCD_FRACTION_W-1:0] result_fraction;
  wire [BMCD_MEAS_FREQ_W-1:0] result_frequency;

  bmcd_tmon_job #(
      .CONTEXTS(CONTEXTS),
      .EO_W    (EO_W)
  ) jobs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_signal_level       (cfg_signal_level),
      .cfg_uw_threshold       (cfg_uw_threshold),
      .load                   (load),
      .free_context           (free_context),
      .context_done           (done),
      .context_aborted        (aborted),
      .context_too_short      (too_short),
      .context_acquisition    (acquisition),
      .context_lane           (context_lane),
      .context_measured       (measured),
      .context_sums           (sums),
      .context_correlate      (correlate),
      .context_correlate_index(correlate_index),
      .context_correlate_data (correlate_data),
      .m_valid                (result_valid),
      .m_context              (result_context),
      .m_cause                (result_cause),
      .m_outside              (result_outside),
      .m_offset               (result_offset),
      .m_fraction             (result_fraction),
      .m_frequency            (result_frequency)
  );

  // Results go out first, and misses leave at the pace of the report unit
  reg [1:0] miss_wait_reg;

  assign miss_pop = !result_valid && !miss_empty && (miss_wait_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_wait_reg <= 2'd0;
    end else if (miss_pop) begin
      miss_wait_reg <= MISS_SPACING[1:0] - 2'd1;
    end else if (miss_wait_reg != 2'd0) begin
      miss_wait_reg <= miss_wait_reg - 2'd1;
    end
  end

  always @(*) begin
    free_context = {CONTEXTS{1'b0}};
    if (result_valid) begin
      free_context[result_context] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_meas_valid <= 1'b0;
    end else begin
      m_meas_valid <= result_valid || miss_pop;
    end
  end

  always @(posedge clk) begin
    if (result_valid) begin
      m_meas_type      <= acquisition[result_context] ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC;
      m_meas_cause     <= result_cause;
      m_meas_outside   <= result_outside;
      m_meas_terminal  <= terminal[result_context*BMCD_TERMINAL_W+:BMCD_TERMINAL_W];
      m_meas_frame     <= frame[result_context*BMCD_FRAME_W+:BMCD_FRAME_W];
      m_meas_slot      <= slot[result_context*BMCD_SLOT_W+:BMCD_SLOT_W];
      m_meas_time_slot <= time_slot[result_context*BMCD_TS_W+:BMCD_TS_W];
      m_meas_offset    <= result_offset;
      m_meas_fraction  <= result_fraction;
      m_meas_frequency <= result_frequency;
    end else if (miss_pop) begin
      {m_meas_type, m_meas_cause, m_meas_terminal, m_meas_frame, m_meas_slot, m_meas_time_slot} <= miss_head;
      m_meas_outside <= 1'b0;
      m_meas_offset <= {BMCD_OFFSET_W{1'b0}};
      m_meas_fraction <= {BMCD_FRACTION_W{1'b0}};
      m_meas_frequency <= {BMCD_MEAS_FREQ_W{1'b0}};
    end
  end

  // Counters
  wire [1:0] count_measured = {
    1'b0, result_valid && result_cause == BMCD_CAUSE_NONE && !result_outside
  };
  wire [1:0] count_no_monitor = {1'b0, starved0} + {1'b0, starved1};
  wire [1:0] count_no_signal = {1'b0, result_valid && result_cause == BMCD_CAUSE_NO_SIGNAL};
  wire [1:0] count_outside = {1'b0, result_valid && result_outside};

  bmcd_counter measured_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_measured),
      .increment(count_measured),
      .count    (stat_measured)
  );

  bmcd_counter no_monitor_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_no_monitor),
      .increment(count_no_monitor),
      .count    (stat_no_monitor)
  );

  bmcd_counter no_signal_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_no_signal),
      .increment(count_no_signal),
      .count    (stat_no_signal)
  );

  bmcd_counter outside_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_outside),
      .increment(count_outside),
      .count    (stat_outside)
  );

  bmcd_counter lost_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_lost),
      .increment(miss_lost),
      .count    (stat_lost)
  );

  // Marks and the overrun flag are not used by the monitors
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = s0_saturated ^ s0_coef_error ^ s1_saturated ^ s1_coef_error ^ miss_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
