// Plan descriptor issue

module bmcd_plan_issue #(
    parameter integer ISSUE_OFFSET = 1,
    parameter integer READ_LATENCY = 3
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        event_issue,
    input  wire        event_relock,
    input  wire [ 7:0] event_frame,
    input  wire [ 4:0] event_ts,
    input  wire [12:0] event_abs_unit,
    input  wire [ 7:0] frame,
    input  wire [ 5:0] n_ts,
    input  wire [ 9:0] l_ts,
    input  wire [ 5:0] next_n_ts,
    input  wire [ 9:0] next_l_ts,
    output wire        issue_req,
    output wire [10:0] issue_address,
    input  wire [31:0] issue_data,
    input  wire        issue_error,
    output reg         desc_valid,
    output reg  [67:0] desc,
    output reg         frame_relock,
    output wire        run_active,
    output reg         enable_write,
    output reg  [ 5:0] enable_slot,
    output reg  [ 1:0] enable_rate,
    output reg  [ 1:0] enable_type,
    output reg  [ 8:0] enable_length,
    output reg  [12:0] enable_start_unit,
    output reg         event_descriptor,
    output reg         event_erasure
);

  `include "bmcd_defs.vh"

  localparam integer TAG_W = 1 + 1 + BMCD_FRAME_W + BMCD_TS_W + BMCD_SLOT_W + BMCD_LTS_W;
  localparam integer LAST_SLOT_VALUE = BMCD_SLOTS - 1;
  localparam [5:0] LAST_SLOT = LAST_SLOT_VALUE[5:0];
  localparam [12:0] ISSUE_UNITS = ISSUE_OFFSET[12:0];

  // Erasure descriptors of a run leave at most one per RUN_SPACING cycles
  localparam integer RUN_SPACING = 8;
  localparam integer RUN_WAIT_VALUE = RUN_SPACING - READ_LATENCY - 1;
  localparam [2:0] RUN_WAIT = RUN_WAIT_VALUE[2:0];

  reg                        active_reg;
  reg                        erase_reg;
  reg     [BMCD_FRAME_W-1:0] seq_frame_reg;
  reg     [   BMCD_TS_W-1:0] seq_ts_reg;
  reg     [ BMCD_SLOT_W-1:0] seq_slot_reg;
  reg     [BMCD_FRAME_W-1:0] stop_frame_reg;
  reg     [   BMCD_TS_W-1:0] stop_ts_reg;
  reg     [            12:0] target_unit_reg;
  reg     [             2:0] pace_reg;
  reg     [       TAG_W-1:0] pipe_reg         [0:READ_LATENCY-1];

  reg                        active_next;
  reg                        erase_next;
  reg     [BMCD_FRAME_W-1:0] seq_frame_next;
  reg     [   BMCD_TS_W-1:0] seq_ts_next;
  reg     [ BMCD_SLOT_W-1:0] seq_slot_next;
  reg     [BMCD_FRAME_W-1:0] stop_frame_next;
  reg     [   BMCD_TS_W-1:0] stop_ts_next;
  reg     [            12:0] target_unit_next;
  reg     [             2:0] pace_next;

  wire                       seq_next_frame;
  wire    [             5:0] seq_n_ts;
  wire    [  BMCD_LTS_W-1:0] seq_l_ts;
  wire                       seq_at_stop;
  wire                       seq_last_ts;
  wire    [BMCD_FRAME_W-1:0] target_frame;
  wire    [   BMCD_TS_W-1:0] target_ts;
  wire    [BMCD_FRAME_W-1:0] stop_distance;
  wire                       run_pending;
  wire                       pipe_busy;
  wire                       run_tail;
  wire                       join_tail;
  wire                       reading;
  wire                       run_emit;
  wire                       pace_running;
  wire    [       TAG_W-1:0] tag_in;
  wire    [       TAG_W-1:0] tag_out;
  integer                    stage;

  // Settings of the frame the sequence is in
  assign seq_next_frame = seq_frame_reg == frame + 1'b1;
  assign seq_n_ts = seq_next_frame ? next_n_ts : n_ts;
  assign seq_l_ts = seq_next_frame ? next_l_ts : l_ts;
  assign seq_last_ts = {1'b0, seq_ts_reg} == seq_n_ts - 1'b1;
  assign seq_at_stop = (seq_frame_reg == stop_frame_reg) & (seq_ts_reg == stop_ts_reg) &
      (seq_slot_reg == LAST_SLOT);

  // Time slot named by an issue point
  assign target_frame = ({1'b0, event_ts} == n_ts - 1'b1) ? event_frame + 1'b1 : event_frame;
  assign target_ts = ({1'b0, event_ts} == n_ts - 1'b1) ? {BMCD_TS_W{1'b0}} : event_ts + 1'b1;

  // Entries left to erase after a re-lock
  // The sequence lies at most a frame ahead of the new time slot 0, so a
  // forward distance of more than half the frame-number range means it is
  // already past it.
  assign stop_distance = event_frame - seq_frame_next;
  assign run_pending = (stop_distance != {BMCD_FRAME_W{1'b0}}) ? ~stop_distance[BMCD_FRAME_W-1] :
      (seq_ts_next == {BMCD_TS_W{1'b0}});

  // Reads still in flight, and a run whose last read is among them
  assign pipe_busy = pipe_reg[0][TAG_W-1] | pipe_reg[1][TAG_W-1] | pipe_reg[2][TAG_W-1];
  assign run_tail = ~active_reg & erase_reg & pipe_busy;

  // Read request, held while an erasure run is paced
  // An issue point that joins a run after its last read makes its first read
  // in the cycle it takes effect, as the run would have read it then.
  assign join_tail = event_issue & run_tail;
  assign reading = (active_reg | join_tail) & (pace_reg == 3'd0);
  assign issue_req = reading;
  assign issue_address = {seq_ts_reg, seq_slot_reg};
  assign run_active = erase_reg & (active_reg | pipe_busy);
  assign pace_running = pace_reg != 3'd0;

  // Entry after the one leaving the read pipeline
  wire [BMCD_FRAME_W-1:0] out_frame = tag_out[BMCD_TS_W+BMCD_SLOT_W+BMCD_LTS_W+:BMCD_FRAME_W];
  wire [BMCD_TS_W-1:0] out_ts = tag_out[BMCD_SLOT_W+BMCD_LTS_W+:BMCD_TS_W];
  wire [BMCD_SLOT_W-1:0] out_slot = tag_out[BMCD_LTS_W+:BMCD_SLOT_W];
  wire [5:0] out_n_ts = (out_frame == frame + 1'b1) ? next_n_ts : n_ts;
  wire out_last_ts = {1'b0, out_ts} == out_n_ts - 1'b1;
  wire out_at_stop = (out_frame == stop_frame_reg) & (out_ts == stop_ts_reg) & (out_slot == LAST_SLOT);

  // Sequence and run control
  // A paced erasure steps the sequence back to the entry after it, because
  // the reads issued behind it are dropped and made again after the wait.
  always @(*) begin
    active_next      = active_reg;
    erase_next       = erase_reg;
    seq_frame_next   = seq_frame_reg;
    seq_ts_next      = seq_ts_reg;
    seq_slot_next    = seq_slot_reg;
    stop_frame_next  = stop_frame_reg;
    stop_ts_next     = stop_ts_reg;
    target_unit_next = target_unit_reg;
    pace_next        = pace_running ? pace_reg - 3'd1 : 3'd0;

    // Advance on every read
    if (reading) begin
      seq_slot_next = seq_slot_reg + 1'b1;
      if (seq_slot_reg == LAST_SLOT) begin
        seq_ts_next = seq_last_ts ? {BMCD_TS_W{1'b0}} : seq_ts_reg + 1'b1;
        seq_frame_next = seq_last_ts ? seq_frame_reg + 1'b1 : seq_frame_reg;
      end
      if (seq_at_stop) begin
        active_next = 1'b0;
      end
    end

    // Step back behind a paced erasure
    if (run_emit) begin
      seq_slot_next = out_slot + 1'b1;
      seq_ts_next = out_ts;
      seq_frame_next = out_frame;
      if (out_slot == LAST_SLOT) begin
        seq_ts_next = out_last_ts ? {BMCD_TS_W{1'b0}} : out_ts + 1'b1;
        seq_frame_next = out_last_ts ? out_frame + 1'b1 : out_frame;
      end
      active_next = ~out_at_stop;
      pace_next   = RUN_WAIT;
    end

    // Extend the run, join it, or start an issue
    if (event_relock) begin
      if (active_next | run_pending) begin
        active_next = 1'b1;
        erase_next = 1'b1;
        stop_frame_next = event_frame;
        stop_ts_next = {BMCD_TS_W{1'b0}};
      end
    end else if (event_issue) begin
      if (active_reg | run_tail) begin
        active_next = 1'b1;
        stop_frame_next = target_frame;
        stop_ts_next = target_ts;
      end else begin
        active_next = 1'b1;
        erase_next = 1'b0;
        seq_frame_next = target_frame;
        seq_ts_next = target_ts;
        seq_slot_next = {BMCD_SLOT_W{1'b0}};
        stop_frame_next = target_frame;
        stop_ts_next = target_ts;
        target_unit_next = event_abs_unit + {3'b000, l_ts} - ISSUE_UNITS;
        // A new issue owes the ended run no wait
        pace_next = 3'd0;
      end
    end
  end

  // Clock issue only while an issue or a run is in flight
  wire issue_clk;
  wire issue_enable = ~rst_n | event_issue | event_relock | active_reg | pipe_busy | pace_running |
      desc_valid | frame_relock;

  bmcd_clock_gate issue_gate (
      .clk        (clk),
      .enable     (issue_enable),
      .test_enable(1'b0),
      .gated_clk  (issue_clk)
  );

  always @(posedge issue_clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      erase_reg <= 1'b0;
      seq_frame_reg <= {BMCD_FRAME_W{1'b0}};
      seq_ts_reg <= {BMCD_TS_W{1'b0}};
      seq_slot_reg <= {BMCD_SLOT_W{1'b0}};
      stop_frame_reg <= {BMCD_FRAME_W{1'b0}};
      stop_ts_reg <= {BMCD_TS_W{1'b0}};
      target_unit_reg <= 13'd0;
      pace_reg <= 3'd0;
    end else begin
      active_reg <= active_next;
      erase_reg <= erase_next;
      seq_frame_reg <= seq_frame_next;
      seq_ts_reg <= seq_ts_next;
      seq_slot_reg <= seq_slot_next;
      stop_frame_reg <= stop_frame_next;
      stop_ts_reg <= stop_ts_next;
      target_unit_reg <= target_unit_next;
      pace_reg <= pace_next;
    end
  end

  // Read pipeline, marked as erasure by a re-lock
  assign tag_in = {
    reading, erase_reg | event_relock, seq_frame_reg, seq_ts_reg, seq_slot_reg, seq_l_ts
  };
  assign tag_out = pipe_reg[READ_LATENCY-1];

  always @(posedge issue_clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < READ_LATENCY; stage = stage + 1) begin
        pipe_reg[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      pipe_reg[0] <= tag_in;
      pipe_reg[0][TAG_W-1] <= reading & ~run_emit;
      for (stage = 1; stage < READ_LATENCY; stage = stage + 1) begin
        pipe_reg[stage] <= pipe_reg[stage-1];
        pipe_reg[stage][TAG_W-1] <= pipe_reg[stage-1][TAG_W-1] & ~run_emit;
        pipe_reg[stage][TAG_W-2] <= pipe_reg[stage-1][TAG_W-2] | event_relock;
      end
    end
  end

  // Descriptor fields
  wire tag_valid = tag_out[TAG_W-1];
  wire tag_erase = tag_out[TAG_W-2] | event_relock;
  wire [BMCD_FRAME_W-1:0] tag_frame = tag_out[BMCD_TS_W+BMCD_SLOT_W+BMCD_LTS_W+:BMCD_FRAME_W];
  wire [BMCD_TS_W-1:0] tag_ts = tag_out[BMCD_SLOT_W+BMCD_LTS_W+:BMCD_TS_W];
  wire [BMCD_SLOT_W-1:0] tag_slot = tag_out[BMCD_LTS_W+:BMCD_SLOT_W];
  wire [BMCD_LTS_W-1:0] tag_l_ts = tag_out[BMCD_LTS_W-1:0];
  wire [BMCD_TYPE_W-1:0] entry_type = issue_data[BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W];
  wire [BMCD_RATE_W-1:0] entry_rate = issue_data[BMCD_PLAN_RATE_LSB+:BMCD_RATE_W];
  wire [BMCD_MOD_W-1:0] entry_mod = issue_data[BMCD_PLAN_MOD_LSB+:BMCD_MOD_W];
  wire [   BMCD_LEN_W-1:0] entry_length = {1'b0, issue_data[BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W]} + 1'b1;
  wire [BMCD_TERMINAL_W-1:0] entry_terminal = issue_data[BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W];
  wire [14:0] ts_units = tag_ts * tag_l_ts;
  wire [BMCD_TICK_W-1:0] start_tick = {ts_units, 3'b000};
  wire emit = tag_valid & (issue_error | (entry_type != BMCD_TYPE_EMPTY));
  assign run_emit = emit & tag_erase;
  wire [BMCD_DESC_FLAGS_W-1:0] flags;

  // Reserved bits are the checker's concern
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_reserved = ^issue_data[31:BMCD_PLAN_RSVD_LSB];
  /* verilator lint_on UNUSEDSIGNAL */

  assign flags[BMCD_FLAG_PLAN_ERROR] = issue_error;
  assign flags[BMCD_FLAG_RELOCK] = tag_erase;
  assign flags[BMCD_FLAG_COEF_ERROR] = 1'b0;
  assign flags[BMCD_FLAG_ERASE] = issue_error | tag_erase;

  // Descriptor and enable update
  always @(posedge issue_clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc <= {BMCD_DESC_W{1'b0}};
      frame_relock <= 1'b0;
      enable_write <= 1'b0;
      enable_slot <= {BMCD_SLOT_W{1'b0}};
      enable_rate <= {BMCD_RATE_W{1'b0}};
      enable_type <= {BMCD_TYPE_W{1'b0}};
      enable_length <= {BMCD_LEN_W{1'b0}};
      enable_start_unit <= 13'd0;
      event_descriptor <= 1'b0;
      event_erasure <= 1'b0;
    end else begin
      desc_valid   <= emit;
      frame_relock <= event_relock;
      if (emit) begin
        desc <= {
          flags,
          start_tick,
          tag_frame,
          tag_ts,
          tag_slot,
          entry_terminal,
          entry_length,
          entry_mod,
          entry_rate,
          entry_type
        };
      end
      enable_write <= emit & ~flags[BMCD_FLAG_ERASE];
      enable_slot <= tag_slot;
      enable_rate <= entry_rate;
      enable_type <= entry_type;
      enable_length <= entry_length;
      enable_start_unit <= target_unit_reg;
      event_descriptor <= emit;
      event_erasure <= emit & tag_erase;
    end
  end

endmodule
