// Monitor context

module bmcd_tmon_context #(
    parameter integer DESC_W = 68,
    parameter integer EO_W   = 24
) (
    clk,
    rst_n,
    frame_lengths,
    load,
    load_tag,
    load_rate,
    load_desc,
    free_context,
    relock,
    abort_marker,
    abort_frame,
    abort_time_slot,
    beat_valid,
    beat_marker,
    beat_slot,
    beat_tag,
    beat_data,
    beat_on_time,
    busy,
    done,
    aborted,
    too_short,
    acquisition,
    lane,
    measured,
    terminal,
    frame,
    slot,
    time_slot,
    sums,
    correlate,
    correlate_index,
    correlate_data
);

  `include "bmcd_defs.vh"

  localparam integer DATA_W = 2 * BMCD_SAMPLE_W;
  localparam integer WINDOW_INDEX_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [BMCD_LENGTHS_W-1:0] frame_lengths;
  input wire load;
  input wire [BMCD_TAG_W-1:0] load_tag;
  input wire [BMCD_RATE_W-1:0] load_rate;
  input wire [DESC_W-1:0] load_desc;
  input wire free_context;
  input wire relock;
  input wire [1:0] abort_marker;
  input wire [2*BMCD_FRAME_W-1:0] abort_frame;
  input wire [2*BMCD_TS_W-1:0] abort_time_slot;
  input wire [1:0] beat_valid;
  input wire [1:0] beat_marker;
  input wire [2*BMCD_SLOT_W-1:0] beat_slot;
  input wire [2*BMCD_TAG_W-1:0] beat_tag;
  input wire [2*DATA_W-1:0] beat_data;
  input wire [1:0] beat_on_time;
  output wire busy;
  output wire done;
  output wire aborted;
  output wire too_short;
  output wire acquisition;
  output wire lane;
  output wire [BMCD_MEASURED_W-1:0] measured;
  output wire [BMCD_TERMINAL_W-1:0] terminal;
  output wire [BMCD_FRAME_W-1:0] frame;
  output wire [BMCD_SLOT_W-1:0] slot;
  output wire [BMCD_TS_W-1:0] time_slot;
  output wire [4*2*EO_W-1:0] sums;
  output wire correlate;
  output wire [WINDOW_INDEX_W-1:0] correlate_index;
  output wire [DATA_W-1:0] correlate_data;

  localparam integer POS_W = 19;
  localparam integer IDLE_W = 10;
  localparam integer IDLE_LIMIT = 1023;
  localparam integer ACQ_MIN_LEN = 64;
  localparam integer ACQ_GUARD = 8;
  localparam integer ACQ_SPARE = 48;
  localparam integer ACQ_CLOSE = 14;
  localparam integer ACQ_LOW = 2 * ACQ_GUARD;
  localparam integer WINDOW_LAST = BMCD_UW_LEN + 2 * BMCD_UW_REACH - 1;
  localparam integer WINDOW_LEAD = BMCD_UW_LEN + BMCD_UW_REACH;

  // Descriptor fields held for the burst
  reg busy_reg;
  reg done_reg;
  reg abort_reg;
  reg short_reg;
  reg acquisition_reg;
  reg [BMCD_RATE_W-1:0] rate_reg;
  reg [BMCD_SLOT_W-1:0] slot_reg;
  reg [BMCD_TS_W-1:0] time_slot_reg;
  reg [BMCD_TERMINAL_W-1:0] terminal_reg;
  reg [BMCD_FRAME_W-1:0] frame_reg;
  reg [BMCD_TICK_W-1:0] start_reg;
  reg [BMCD_MEASURED_W-1:0] measured_reg;
  reg [POS_W-1:0] low_reg;
  reg [POS_W-1:0] middle_reg;
  reg [POS_W-1:0] high_reg;
  reg [POS_W-1:0] close_reg;
  reg [POS_W-1:0] window_reg;
  reg [IDLE_W-1:0] idle_reg;

  wire [BMCD_TYPE_W-1:0] desc_type = load_desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
  wire [BMCD_LEN_W-1:0] desc_len = load_desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W];
  wire desc_acq = (desc_type == BMCD_TYPE_ACQ);
  wire desc_short = desc_acq && (desc_len < ACQ_MIN_LEN[BMCD_LEN_W-1:0]);
  wire [BMCD_MEASURED_W-1:0] desc_measured = desc_acq ?
      (desc_short ? {BMCD_MEASURED_W{1'b0}} : desc_len - ACQ_SPARE[BMCD_LEN_W-1:0]) : desc_len;
  wire [POS_W-1:0] desc_low = desc_acq ? ACQ_LOW[POS_W-1:0] : {POS_W{1'b0}};
  wire [POS_W-1:0] desc_half = {
    {(POS_W - BMCD_MEASURED_W) {1'b0}}, desc_measured[BMCD_MEASURED_W-1:1], 1'b0
  };
  wire [POS_W-1:0] desc_span = {{(POS_W - BMCD_MEASURED_W - 1) {1'b0}}, desc_measured, 1'b0};
  wire [POS_W-1:0] len_twice = {{(POS_W - BMCD_LEN_W - 1) {1'b0}}, desc_len, 1'b0};
  wire [POS_W-1:0] len_wide = {{(POS_W - BMCD_LEN_W) {1'b0}}, desc_len};

  // Pick the lane of the slot
  wire my_lane = slot_reg[BMCD_SLOT_W-1];
  wire in_valid = beat_valid[my_lane];
  wire in_marker = beat_marker[my_lane];
  wire [BMCD_SLOT_W-1:0] in_slot = beat_slot[my_lane*BMCD_SLOT_W+:BMCD_SLOT_W];
  wire [BMCD_TAG_W-1:0] in_tag = beat_tag[my_lane*BMCD_TAG_W+:BMCD_TAG_W];
  wire [DATA_W-1:0] in_data = beat_data[my_lane*DATA_W+:DATA_W];
  wire in_on_time = beat_on_time[my_lane];
  wire in_slot_beat = busy_reg && in_valid && (in_slot == slot_reg);

  // Abort marker naming this burst
  wire in_abort = in_slot_beat && in_marker && abort_marker[my_lane] &&
                  (abort_frame[my_lane*BMCD_FRAME_W+:BMCD_FRAME_W] == frame_reg) &&
                  (abort_time_slot[my_lane*BMCD_TS_W+:BMCD_TS_W] == time_slot_reg);

  wire [BMCD_FRAME_W-1:0] in_frame = in_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] in_tick = in_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
  wire same_frame = (in_frame == frame_reg);
  wire frame_before = (in_frame == frame_reg - 1'b1);
  wire frame_after = (in_frame == frame_reg + 1'b1);
  wire [POS_W-1:0] tick_delta = {1'b0, in_tick} - {1'b0, start_reg};

  // Cross the frame edge with the length of the frame before it
  wire [BMCD_LENGTH_INDEX_W-1:0] own_entry = frame_reg[BMCD_LENGTH_INDEX_W-1:0];
  wire [BMCD_LENGTH_INDEX_W-1:0] previous_entry = own_entry - 1'b1;
  wire [BMCD_TICK_W-1:0] own_length = frame_lengths[own_entry*BMCD_TICK_W+:BMCD_TICK_W];
  wire [BMCD_TICK_W-1:0] previous_length = frame_lengths[previous_entry*BMCD_TICK_W+:BMCD_TICK_W];
  wire [POS_W-1:0]       frame_shift = frame_before ? -{1'b0, previous_length} :
                                       frame_after ? {1'b0, own_length} : {POS_W{1'b0}};

  // Clock the burst fields, stage B and the tone sums only on a load, a beat of the slot and
  // the stage after it
  wire data_clk;
  reg hit_reg;

  bmcd_clock_gate data_gate (
      .clk        (clk),
      .enable     (load | in_slot_beat | hit_reg),
      .test_enable(1'b0),
      .gated_clk  (data_clk)
  );

  // Stage B, offset in ticks
  reg [POS_W-1:0] delta_reg;
  reg [DATA_W-1:0] data_reg;
  reg on_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= 1'b0;
    end else begin
      hit_reg <= in_slot_beat && !in_marker && !done_reg && (same_frame || frame_before || frame_after);
    end
  end

  always @(posedge data_clk) begin
    if (in_slot_beat) begin
      delta_reg   <= tick_delta + frame_shift;
      data_reg    <= in_data;
      on_time_reg <= in_on_time;
    end
  end

  // Stage C, position in half symbols
  wire signed [POS_W-1:0] position = $signed(delta_reg) >>> rate_reg;
  wire signed [POS_W-1:0] symbol = position >>> 1;
  wire signed [POS_W-1:0] window_index = symbol - $signed(window_reg);
  wire in_region = hit_reg && (position >= $signed(low_reg)) && (position < $signed(high_reg));
  wire second_half = (position >= $signed(middle_reg));
  wire closing = hit_reg && (position >= $signed(close_reg));
  wire                    in_window = hit_reg && acquisition_reg && !short_reg && on_time_reg &&
                          (window_index >= 0) && (window_index <= $signed(
      WINDOW_LAST[POS_W-1:0]
  ));

  // Tone sums, E and O per half
  reg signed [EO_W-1:0] sum_i_reg[0:3];
  reg signed [EO_W-1:0] sum_q_reg[0:3];
  wire [1:0] sum_index = {second_half, position[0]};
  wire signed [EO_W-1:0] sample_i = {
    {(EO_W - BMCD_SAMPLE_W) {data_reg[BMCD_SAMPLE_W-1]}}, data_reg[BMCD_SAMPLE_W-1:0]
  };
  wire signed [EO_W-1:0] sample_q = {
    {(EO_W - BMCD_SAMPLE_W) {data_reg[DATA_W-1]}}, data_reg[DATA_W-1:BMCD_SAMPLE_W]
  };
  wire signed [EO_W-1:0] term_i = position[1] ? -sample_i : sample_i;
  wire signed [EO_W-1:0] term_q = position[1] ? -sample_q : sample_q;

  integer index;

  always @(posedge data_clk) begin
    if (load) begin
      for (index = 0; index < 4; index = index + 1) begin
        sum_i_reg[index] <= {EO_W{1'b0}};
        sum_q_reg[index] <= {EO_W{1'b0}};
      end
    end else if (in_region && !done_reg) begin
      sum_i_reg[sum_index] <= sum_i_reg[sum_index] + term_i;
      sum_q_reg[sum_index] <= sum_q_reg[sum_index] + term_q;
    end
  end

  // Burst fields, loaded at the marker
  always @(posedge data_clk) begin
    if (load) begin
      acquisition_reg <= desc_acq;
      short_reg       <= desc_short;
      rate_reg        <= load_rate;
      slot_reg        <= load_desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
      time_slot_reg   <= load_desc[BMCD_DESC_TS_LSB+:BMCD_TS_W];
      terminal_reg    <= load_desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W];
      frame_reg       <= load_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W];
      start_reg       <= load_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
      measured_reg    <= desc_measured;
      low_reg         <= desc_low;
      middle_reg      <= desc_low + desc_half;
      high_reg        <= desc_low + desc_span;
      close_reg       <= desc_acq ? len_twice + ACQ_CLOSE[POS_W-1:0] : len_twice - 1'b1;
      window_reg      <= len_wide - WINDOW_LEAD[POS_W-1:0];
    end
  end

  // Time out after 1,024 cycles without a beat of the slot. A beat in the last of them still
  // keeps the context open.
  wire idle_expired = (idle_reg == IDLE_LIMIT[IDLE_W-1:0]) && !in_slot_beat;

  // A re-lock, an abort marker or a stopped stream closes the burst without a measurement
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      abort_reg <= 1'b0;
      idle_reg  <= {IDLE_W{1'b0}};
    end else if (load) begin
      busy_reg  <= 1'b1;
      done_reg  <= 1'b0;
      abort_reg <= 1'b0;
      idle_reg  <= {IDLE_W{1'b0}};
    end else if (free_context) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else if (busy_reg && !done_reg) begin
      if (relock || in_abort || idle_expired) begin
        done_reg  <= 1'b1;
        abort_reg <= 1'b1;
      end else if (closing) begin
        done_reg <= 1'b1;
      end
      idle_reg <= in_slot_beat ? {IDLE_W{1'b0}} : idle_reg + 1'b1;
    end
  end

  assign busy = busy_reg;
  assign done = done_reg;
  assign aborted = abort_reg;
  assign too_short = short_reg;
  assign acquisition = acquisition_reg;
  assign lane = my_lane;
  assign measured = measured_reg;
  assign terminal = terminal_reg;
  assign frame = frame_reg;
  assign slot = slot_reg;
  assign time_slot = time_slot_reg;
  assign correlate = in_window && !done_reg;
  assign correlate_index = window_index[WINDOW_INDEX_W-1:0];
  assign correlate_data = data_reg;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_sums
      assign sums[part*2*EO_W+:2*EO_W] = {sum_q_reg[part], sum_i_reg[part]};
    end
  endgenerate

  // Rate, modulation, frame, start and flags come from the marker beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_W-1:0] unused_desc = load_desc;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
