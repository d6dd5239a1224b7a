// Plan commit checker

module bmcd_plan_check #(
    parameter integer BUILD_A      = 0,
    parameter integer READ_LATENCY = 3
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        take,
    input  wire [ 5:0] n_ts,
    input  wire [ 9:0] l_ts,
    output wire        check_req,
    output wire [10:0] check_address,
    input  wire        check_grant,
    input  wire [31:0] check_data,
    input  wire        check_error,
    output wire        busy,
    output reg         done,
    output reg         pass,
    output reg  [ 4:0] cause,
    output reg  [10:0] location
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam integer TICK_W = BMCD_TICK_W;
  localparam integer GAP_W = 10;
  localparam integer TAIL_W = 1 + 1 + BMCD_RATE_W + GAP_W;
  localparam integer TAG_W = 1 + 1 + 1 + BMCD_TS_W + BMCD_SLOT_W;
  localparam integer LEAD_SYMBOLS = 8;
  localparam integer DECISION_SYMBOLS = 16;
  localparam integer MONITOR_TAIL = BMCD_MONITOR_TAIL;
  localparam integer MONITOR_LIMIT = 8;
  localparam integer MARKER_LEAD_DATA = (BUILD_A != 0) ? 4 : 8;
  localparam integer ACQ_TAIL_SYMBOLS = 8;
  localparam integer PFB_DELAY = 12;
  localparam integer FILL_START = 12;
  localparam integer HEADER_SYMBOLS = (BUILD_A != 0) ? 56 : 0;
  localparam integer LATE_SYMBOLS = (BUILD_A != 0) ? 4 : 0;

  localparam [2:0] CAUSE_MALFORMED = 3'd0;
  localparam [2:0] CAUSE_UNCORRECTABLE = 3'd1;
  localparam [2:0] CAUSE_OVERLOAD = 3'd2;
  localparam [2:0] CAUSE_GUARD = 3'd3;
  localparam [2:0] CAUSE_GAP = 3'd4;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WALK = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_FINAL = 3'd3;
  localparam [2:0] STATE_DONE = 3'd4;

  /* verilator lint_off UNUSEDSIGNAL */
  // Filter delay after the FFT at one rate, in ticks
  function integer filter_delay;
    input [1:0] rate;
    begin
      case (rate)
        BMCD_RATE_4096: filter_delay = BMCD_CHAIN_DELAY_4096 - PFB_DELAY;
        BMCD_RATE_2048: filter_delay = BMCD_CHAIN_DELAY_2048 - PFB_DELAY;
        default: filter_delay = BMCD_CHAIN_DELAY_1024 - PFB_DELAY;
      endcase
    end
  endfunction

  // Rate guard from the end of the old burst, for a new burst with an 8-symbol marker lead
  // The switch-over rule counts from the old burst's last on-time symbol,
  // one symbol period before the tick that ends the burst here.
  function [8:0] required_guard;
    input [1:0] old_rate;
    input old_acq;
    input [1:0] new_rate;
    integer old_period;
    integer new_period;
    integer tail;
    integer fill;
    integer guard;
    begin
      old_period = 2 << old_rate;
      new_period = 2 << new_rate;
      tail = (old_acq ? ACQ_TAIL_SYMBOLS : DECISION_SYMBOLS) * old_period;
      fill = 8 * ((filter_delay(new_rate) - FILL_START + 7) / 8);
      guard = tail + filter_delay(old_rate) + 13 + LEAD_SYMBOLS * new_period + fill - old_period;
      required_guard = (old_rate != new_rate) ? guard[8:0] : 9'd0;
    end
  endfunction

  // Shorter marker lead of data bursts, in ticks
  function [8:0] lead_credit;
    input [1:0] new_rate;
    input new_data;
    integer credit;
    begin
      credit = new_data ? (LEAD_SYMBOLS - MARKER_LEAD_DATA) * (2 << new_rate) : 0;
      lead_credit = credit[8:0];
    end
  endfunction

  // Build A gap between bursts, in ticks
  function [8:0] required_gap;
    input [1:0] old_rate;
    input [1:0] new_rate;
    integer longest;
    integer gap;
    begin
      longest = 2 << ((old_rate > new_rate) ? old_rate : new_rate);
      gap = (BUILD_A != 0) ? LEAD_SYMBOLS * longest : 0;
      required_gap = gap[8:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [            2:0] state_reg;
  reg     [  BMCD_TS_W-1:0] walk_ts_reg;
  reg     [BMCD_SLOT_W-1:0] walk_slot_reg;
  reg     [      TAG_W-1:0] pipe_reg             [0:READ_LATENCY-1];
  reg     [     TAIL_W-1:0] tail_pipe_reg        [0:READ_LATENCY-1];
  reg                       active_sel_reg;
  reg                       active_valid_reg;
  reg     [            6:0] active_spill_reg;
  reg     [            3:0] active_base_reg;
  reg     [            3:0] demand_reg           [            0:31];
  reg     [            6:0] reach_reg;
  reg     [            6:0] reach_alone_reg;
  reg     [            6:0] spill_reg;
  reg     [     TICK_W-1:0] ts_start_reg;
  reg                       prev_valid_reg;
  reg     [            1:0] prev_rate_reg;
  reg                       prev_acq_reg;
  reg     [     TICK_W-1:0] prev_end_reg;
  reg     [     TICK_W-1:0] prev_limit_reg       [             0:2];
  reg                       first_valid_reg;
  reg     [            1:0] first_rate_reg;
  reg                       first_data_reg;
  reg     [     TICK_W-1:0] first_start_reg;
  reg                       slot_valid_reg;
  reg     [BMCD_SLOT_W-1:0] slot_reg;
  reg     [  BMCD_TS_W-1:0] slot_ts_reg;
  reg     [     TAIL_W-1:0] slot_tail_reg;
  reg                       slot_last_valid_reg;
  reg     [            1:0] slot_last_rate_reg;
  reg                       slot_last_acq_reg;
  reg     [     TICK_W-1:0] slot_last_end_reg;
  reg     [     TICK_W-1:0] slot_last_limit_reg  [             0:2];
  reg                       slot_first_valid_reg;
  reg     [            1:0] slot_first_rate_reg;
  reg                       slot_first_data_reg;
  reg     [     TICK_W-1:0] slot_first_start_reg;
  reg     [     TICK_W-1:0] slot_frame_end_reg;
  reg     [            4:0] fault_reg;
  reg                       fault_seen_reg;
  reg     [           10:0] location_reg;
  reg     [            6:0] candidate_spill_reg;
  reg     [            3:0] candidate_base_reg;
  reg                       final_overload_reg;

  wire                      walk_last;
  wire                      granted;
  wire    [     TAIL_W-1:0] tail_read_data;
  wire    [      TAG_W-1:0] tag;
  wire    [     TAIL_W-1:0] tag_tail;
  wire                      tail_write;
  wire    [     TAIL_W-1:0] tail_write_data;
  wire                      pipe_busy;
  integer                   stage;
  integer                   demand_index;
  integer                   limit_index;
  integer                   overload_index;

  // Clock the checker only while a check runs or the active plan is taken
  wire                      check_clk;

  bmcd_clock_gate check_gate (
      .clk        (clk),
      .enable     (~rst_n | start | busy | done | take),
      .test_enable(1'b0),
      .gated_clk  (check_clk)
  );

  // Walk slot by slot, time slot by time slot
  assign walk_last = ({1'b0, walk_ts_reg} == n_ts - 1'b1) & (&walk_slot_reg);
  assign check_req = state_reg == STATE_WALK;
  assign check_address = {walk_ts_reg, walk_slot_reg};
  assign granted = check_req & check_grant;
  assign busy = state_reg != STATE_IDLE;

  always @(posedge check_clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      walk_ts_reg <= {BMCD_TS_W{1'b0}};
      walk_slot_reg <= {BMCD_SLOT_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_WALK;
            walk_ts_reg <= {BMCD_TS_W{1'b0}};
            walk_slot_reg <= {BMCD_SLOT_W{1'b0}};
          end
        end
        STATE_WALK: begin
          if (granted) begin
            if (walk_last) begin
              state_reg <= STATE_DRAIN;
            end else if ({1'b0, walk_ts_reg} == n_ts - 1'b1) begin
              walk_ts_reg   <= {BMCD_TS_W{1'b0}};
              walk_slot_reg <= walk_slot_reg + 1'b1;
            end else begin
              walk_ts_reg <= walk_ts_reg + 1'b1;
            end
          end
        end
        STATE_DRAIN: begin
          if (!pipe_busy) begin
            state_reg <= STATE_FINAL;
          end
        end
        STATE_FINAL: begin
          state_reg <= STATE_DONE;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Active plan's end of each slot, two halves swapped at a take
  bmcd_ram_1r1w #(
      .DEPTH     (2 * BMCD_SLOTS),
      .WIDTH     (TAIL_W),
      .OUTPUT_REG(0)
  ) tail_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (granted),
      .read_address ({active_sel_reg, walk_slot_reg}),
      .read_data    (tail_read_data),
      .write_enable (tail_write),
      .write_address({~active_sel_reg, slot_reg}),
      .write_data   (tail_write_data)
  );

  // Read pipeline
  always @(posedge check_clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < READ_LATENCY; stage = stage + 1) begin
        pipe_reg[stage] <= {TAG_W{1'b0}};
        tail_pipe_reg[stage] <= {TAIL_W{1'b0}};
      end
    end else begin
      pipe_reg[0] <= {
        granted,
        walk_ts_reg == {BMCD_TS_W{1'b0}},
        {1'b0, walk_ts_reg} == n_ts - 1'b1,
        walk_ts_reg,
        walk_slot_reg
      };
      tail_pipe_reg[0] <= {TAIL_W{1'b0}};
      tail_pipe_reg[1] <= {tail_read_data[TAIL_W-1] & active_valid_reg, tail_read_data[TAIL_W-2:0]};
      for (stage = 1; stage < READ_LATENCY; stage = stage + 1) begin
        pipe_reg[stage] <= pipe_reg[stage-1];
      end
      for (stage = 2; stage < READ_LATENCY; stage = stage + 1) begin
        tail_pipe_reg[stage] <= tail_pipe_reg[stage-1];
      end
    end
  end

  assign tag = pipe_reg[READ_LATENCY-1];
  assign tag_tail = tail_pipe_reg[READ_LATENCY-1];
  assign pipe_busy = pipe_reg[0][TAG_W-1] | pipe_reg[1][TAG_W-1] | pipe_reg[2][TAG_W-1] |
      slot_valid_reg;

  // Entry fields
  wire entry_valid = tag[TAG_W-1];
  wire entry_first = tag[TAG_W-2];
  wire entry_last = tag[TAG_W-3];
  wire [BMCD_TS_W-1:0] entry_ts = tag[BMCD_SLOT_W+:BMCD_TS_W];
  wire [BMCD_SLOT_W-1:0] entry_slot = tag[BMCD_SLOT_W-1:0];
  wire [1:0] entry_type = check_data[BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W];
  wire [1:0] entry_rate = check_data[BMCD_PLAN_RATE_LSB+:BMCD_RATE_W];
  wire [1:0] entry_mod = check_data[BMCD_PLAN_MOD_LSB+:BMCD_MOD_W];
  wire [8:0] entry_length = {1'b0, check_data[BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W]} + 1'b1;
  wire [5:0] entry_reserved = check_data[31:BMCD_PLAN_RSVD_LSB];
  wire entry_burst_type = entry_type != BMCD_TYPE_EMPTY;
  wire entry_monitor = (entry_type == BMCD_TYPE_SYNC) | (entry_type == BMCD_TYPE_ACQ);
  wire entry_data = entry_type == BMCD_TYPE_DATA;
  wire [12:0] length_ticks = {4'b0000, entry_length} << (entry_rate + 1'b1);
  wire [12:0] ts_ticks = {l_ts, 3'b000};

  // A build A data burst sends its preamble and unique word first and may arrive late
  wire [9:0] air_symbols = {1'b0, entry_length} + (entry_data ? HEADER_SYMBOLS[9:0] : 10'd0);
  wire [9:0] fit_symbols = air_symbols + (entry_data ? LATE_SYMBOLS[9:0] : 10'd0);
  wire [13:0] air_ticks = {4'b0000, air_symbols} << (entry_rate + 1'b1);
  wire [13:0] fit_ticks = {4'b0000, fit_symbols} << (entry_rate + 1'b1);
  wire [            8:0] window_after = (entry_type == BMCD_TYPE_ACQ) ?
      (9'd16 << entry_rate) + MONITOR_TAIL[8:0] : MONITOR_TAIL[8:0];
  wire spill = {1'b0, length_ticks} + {5'b00000, window_after} > {1'b0, ts_ticks};
  wire [8:0] window_before = 9'd16 << entry_rate;
  wire longer_than_frame = (n_ts == 6'd1) & ({1'b0, length_ticks} + {5'b00000, window_after} +
      {5'b00000, window_before} > {1'b0, ts_ticks});
  wire over_capacity = fit_ticks > {1'b0, ts_ticks};
  wire                   bad_fields = (entry_reserved != 6'd0) | (entry_burst_type &
      ((entry_rate == 2'd3) | (entry_mod > BMCD_MOD_8PSK) | over_capacity));
  wire burst = entry_valid & ~check_error & ~bad_fields & entry_burst_type;
  wire monitor = burst & entry_monitor;
  wire [TICK_W-1:0] ts_start = entry_first ? {TICK_W{1'b0}} : ts_start_reg;
  wire [TICK_W-1:0] burst_end = ts_start + {4'd0, air_ticks};
  wire prev_valid = ~entry_first & prev_valid_reg;
  wire first_valid = ~entry_first & first_valid_reg;
  wire entry_acq = entry_type == BMCD_TYPE_ACQ;
  wire [TICK_W-1:0] credited_start = ts_start + {9'd0, lead_credit(entry_rate, entry_data)};
  wire [TICK_W-1:0] gap_limit = prev_end_reg + {9'd0, required_gap(prev_rate_reg, entry_rate)};
  wire guard_short = burst & prev_valid & (prev_rate_reg != entry_rate) &
      (credited_start < prev_limit_reg[entry_rate]);
  wire gap_short = burst & prev_valid & (ts_start < gap_limit);
  wire [4:0] prev_index = (entry_ts == 5'd0) ? n_ts[4:0] - 1'b1 : entry_ts - 1'b1;
  wire [4:0] next_index = entry_last ? 5'd0 : entry_ts + 1'b1;
  wire [TICK_W-1:0] limit_0 = burst_end + {9'd0, required_guard(
      entry_rate, entry_acq, BMCD_RATE_4096
  )};
  wire [TICK_W-1:0] limit_1 = burst_end + {9'd0, required_guard(
      entry_rate, entry_acq, BMCD_RATE_2048
  )};
  wire [TICK_W-1:0] limit_2 = burst_end + {9'd0, required_guard(
      entry_rate, entry_acq, BMCD_RATE_1024
  )};
  wire [4:0] entry_fault;

  assign entry_fault[CAUSE_MALFORMED] = entry_valid & ~check_error & bad_fields;
  assign entry_fault[CAUSE_UNCORRECTABLE] = entry_valid & check_error;
  assign entry_fault[CAUSE_OVERLOAD] = 1'b0;
  assign entry_fault[CAUSE_GUARD] = guard_short | (gap_short & (prev_rate_reg != entry_rate));
  assign entry_fault[CAUSE_GAP] = gap_short & (prev_rate_reg == entry_rate);

  // Slot state and monitor demand
  always @(posedge check_clk) begin
    if (!rst_n) begin
      ts_start_reg <= {TICK_W{1'b0}};
      prev_valid_reg <= 1'b0;
      prev_rate_reg <= 2'd0;
      prev_acq_reg <= 1'b0;
      prev_end_reg <= {TICK_W{1'b0}};
      first_valid_reg <= 1'b0;
      first_rate_reg <= 2'd0;
      first_data_reg <= 1'b0;
      first_start_reg <= {TICK_W{1'b0}};
      reach_reg <= 7'd0;
      reach_alone_reg <= 7'd0;
      spill_reg <= 7'd0;
      for (demand_index = 0; demand_index < 3; demand_index = demand_index + 1) begin
        prev_limit_reg[demand_index] <= {TICK_W{1'b0}};
      end
      for (demand_index = 0; demand_index < 32; demand_index = demand_index + 1) begin
        demand_reg[demand_index] <= 4'd0;
      end
    end else if (start & (state_reg == STATE_IDLE)) begin
      reach_reg <= 7'd0;
      reach_alone_reg <= 7'd0;
      spill_reg <= 7'd0;
      for (demand_index = 0; demand_index < 32; demand_index = demand_index + 1) begin
        demand_reg[demand_index] <= 4'd0;
      end
    end else if (entry_valid) begin
      ts_start_reg <= ts_start + {5'd0, ts_ticks};
      if (burst) begin
        prev_valid_reg <= 1'b1;
        prev_rate_reg <= entry_rate;
        prev_acq_reg <= entry_acq;
        prev_end_reg <= burst_end;
        prev_limit_reg[0] <= limit_0;
        prev_limit_reg[1] <= limit_1;
        prev_limit_reg[2] <= limit_2;
      end else begin
        prev_valid_reg <= prev_valid;
      end
      if (burst & ~first_valid) begin
        first_valid_reg <= 1'b1;
        first_rate_reg  <= entry_rate;
        first_data_reg  <= entry_data;
        first_start_reg <= ts_start;
      end else begin
        first_valid_reg <= first_valid;
      end
      if (monitor & (entry_ts == 5'd0) && reach_reg != 7'h7F) begin
        reach_reg <= reach_reg + 1'b1;
      end
      if (monitor & (entry_ts == 5'd0) & ~spill && reach_alone_reg != 7'h7F) begin
        reach_alone_reg <= reach_alone_reg + 1'b1;
      end
      if (monitor & spill & entry_last && spill_reg != 7'h7F) begin
        spill_reg <= spill_reg + 1'b1;
      end

      // Count a window once in each time slot it touches
      // With N_TS of 1 a window longer than the frame overlaps its own
      // repetition, so it takes a second context and counts twice.
      for (demand_index = 0; demand_index < 32; demand_index = demand_index + 1) begin
        if (monitor) begin
          demand_reg[demand_index] <= demand_add(
              demand_reg[demand_index],
              {1'b0, (prev_index == demand_index[4:0]) | (entry_ts == demand_index[4:0]) |
                  (spill && next_index == demand_index[4:0])} +
                  {1'b0, longer_than_frame}
          );
        end
      end
    end
  end

  // Saturating demand count
  function [3:0] demand_add;
    input [3:0] count;
    input [1:0] increment;
    reg [4:0] sum;
    begin
      sum = {1'b0, count} + {3'b000, increment};
      demand_add = sum[4] ? 4'hF : sum[3:0];
    end
  endfunction

  // Snapshot at the last entry of a slot
  always @(posedge check_clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      slot_reg <= {BMCD_SLOT_W{1'b0}};
      slot_ts_reg <= {BMCD_TS_W{1'b0}};
      slot_tail_reg <= {TAIL_W{1'b0}};
      slot_last_valid_reg <= 1'b0;
      slot_last_rate_reg <= 2'd0;
      slot_last_acq_reg <= 1'b0;
      slot_last_end_reg <= {TICK_W{1'b0}};
      slot_first_valid_reg <= 1'b0;
      slot_first_rate_reg <= 2'd0;
      slot_first_data_reg <= 1'b0;
      slot_first_start_reg <= {TICK_W{1'b0}};
      slot_frame_end_reg <= {TICK_W{1'b0}};
      for (limit_index = 0; limit_index < 3; limit_index = limit_index + 1) begin
        slot_last_limit_reg[limit_index] <= {TICK_W{1'b0}};
      end
    end else begin
      slot_valid_reg <= entry_valid & entry_last;
      if (entry_valid & entry_last) begin
        slot_reg <= entry_slot;
        slot_ts_reg <= entry_ts;
        slot_tail_reg <= tag_tail;
        slot_frame_end_reg <= ts_start + {5'd0, ts_ticks};
        slot_last_valid_reg <= burst | prev_valid;
        slot_last_rate_reg <= burst ? entry_rate : prev_rate_reg;
        slot_last_acq_reg <= burst ? entry_acq : prev_acq_reg;
        slot_last_end_reg <= burst ? burst_end : prev_end_reg;
        slot_last_limit_reg[0] <= burst ? limit_0 : prev_limit_reg[0];
        slot_last_limit_reg[1] <= burst ? limit_1 : prev_limit_reg[1];
        slot_last_limit_reg[2] <= burst ? limit_2 : prev_limit_reg[2];
        slot_first_valid_reg <= burst | first_valid;
        slot_first_rate_reg <= first_valid ? first_rate_reg : entry_rate;
        slot_first_data_reg <= first_valid ? first_data_reg : entry_data;
        slot_first_start_reg <= first_valid ? first_start_reg : ts_start;
      end
    end
  end

  // Frame-edge checks of one slot
  wire tail_valid = slot_tail_reg[TAIL_W-1];
  wire tail_acq = slot_tail_reg[TAIL_W-2];
  wire [1:0] tail_rate = slot_tail_reg[GAP_W+:BMCD_RATE_W];
  wire [GAP_W-1:0] tail_gap = slot_tail_reg[GAP_W-1:0];
  wire [TICK_W:0] wrap_reach = {1'b0, slot_frame_end_reg} + {1'b0, slot_first_start_reg};
  wire [  TICK_W:0]     cross_reach = {{(TICK_W - GAP_W + 1) {1'b0}}, tail_gap} +
      {1'b0, slot_first_start_reg};
  wire [8:0] first_credit = lead_credit(slot_first_rate_reg, slot_first_data_reg);
  wire [TICK_W:0] wrap_credited = wrap_reach + {{(TICK_W - 8) {1'b0}}, first_credit};
  wire [TICK_W:0] cross_credited = cross_reach + {{(TICK_W - 8) {1'b0}}, first_credit};
  wire [TICK_W:0] wrap_gap_limit = {1'b0, slot_last_end_reg} + {{(TICK_W - 8) {1'b0}}, required_gap(
      slot_last_rate_reg, slot_first_rate_reg
  )};
  wire [TICK_W:0] cross_guard = {
    {(TICK_W - 8) {1'b0}}, required_guard(tail_rate, tail_acq, slot_first_rate_reg)
  };
  wire [TICK_W:0] cross_gap = {{(TICK_W - 8) {1'b0}}, required_gap(tail_rate, slot_first_rate_reg)};
  wire [TICK_W-1:0] end_gap = slot_frame_end_reg - slot_last_end_reg;
  wire wrap_check = slot_valid_reg & slot_last_valid_reg;
  wire cross_check = slot_valid_reg & tail_valid & slot_first_valid_reg;
  wire wrap_short = wrap_check & ((wrap_credited < {1'b0, slot_last_limit_reg[slot_first_rate_reg]}) |
      (wrap_reach < wrap_gap_limit));
  wire cross_short = cross_check & ((cross_credited < cross_guard) | (cross_reach < cross_gap));
  wire [4:0] slot_fault;

  assign slot_fault[CAUSE_MALFORMED] = 1'b0;
  assign slot_fault[CAUSE_UNCORRECTABLE] = 1'b0;
  assign slot_fault[CAUSE_OVERLOAD] = 1'b0;
  assign slot_fault[CAUSE_GUARD] = (wrap_short & (slot_last_rate_reg != slot_first_rate_reg)) |
      (cross_short & (tail_rate != slot_first_rate_reg));
  assign slot_fault[CAUSE_GAP] = (wrap_short & (slot_last_rate_reg == slot_first_rate_reg)) |
      (cross_short & (tail_rate == slot_first_rate_reg));

  assign tail_write = slot_valid_reg;

  // Terminal field is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_terminal = ^check_data[BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W];
  /* verilator lint_on UNUSEDSIGNAL */
  assign tail_write_data = {
    slot_last_valid_reg,
    slot_last_acq_reg,
    slot_last_rate_reg,
    (end_gap > {{(TICK_W - GAP_W) {1'b0}}, {GAP_W{1'b1}}}) ? {GAP_W{1'b1}} : end_gap[GAP_W-1:0]
  };

  // Demand across the frame edge
  // Only windows that touch the edge time slot through the wrap alone are
  // taken out. With N_TS of 1 or 2 the wrapping windows touch it otherwise too.
  wire [3:0] demand_last = demand_reg[n_ts[4:0]-1'b1];
  wire       wide_frame = n_ts > 6'd2;
  wire [6:0] spill_only = wide_frame ? spill_reg : 7'd0;
  wire [6:0] reach_only = wide_frame ? reach_reg : (n_ts == 6'd2) ? reach_alone_reg : 7'd0;
  wire [7:0] first_sum = {4'd0, demand_reg[0]} + {1'b0, active_spill_reg};
  wire [7:0] first_limit = MONITOR_LIMIT[7:0] + {1'b0, spill_only};
  wire [7:0] last_sum = {4'd0, active_base_reg} + {1'b0, reach_reg};
  wire [7:0] last_limit = MONITOR_LIMIT[7:0];
  wire [3:0] base_next = ({3'd0, demand_last} > reach_only) ? demand_last - reach_only[3:0] : 4'd0;
  reg        overload;

  always @(*) begin
    overload = 1'b0;
    for (overload_index = 0; overload_index < 32; overload_index = overload_index + 1) begin
      if (overload_index < n_ts && demand_reg[overload_index] > MONITOR_LIMIT[3:0]) begin
        overload = 1'b1;
      end
    end
  end

  // Faults and result
  always @(posedge check_clk) begin
    if (!rst_n) begin
      fault_reg <= 5'd0;
      fault_seen_reg <= 1'b0;
      location_reg <= 11'd0;
      final_overload_reg <= 1'b0;
      candidate_spill_reg <= 7'd0;
      candidate_base_reg <= 4'd0;
      done <= 1'b0;
      pass <= 1'b0;
      cause <= 5'd0;
      location <= 11'd0;
    end else begin
      done <= 1'b0;
      if (start & (state_reg == STATE_IDLE)) begin
        fault_reg <= 5'd0;
        fault_seen_reg <= 1'b0;
        location_reg <= 11'd0;
      end else begin
        fault_reg <= fault_reg | entry_fault | slot_fault;

        // Take the slot fault first. It is flagged a cycle after the slot's last
        // entry, when the entry judged alongside it may already be the next slot's.
        if (!fault_seen_reg && |slot_fault) begin
          fault_seen_reg <= 1'b1;
          location_reg   <= {slot_ts_reg, slot_reg};
        end else if (!fault_seen_reg && |entry_fault) begin
          fault_seen_reg <= 1'b1;
          location_reg   <= {entry_ts, entry_slot};
        end
      end
      if (state_reg == STATE_FINAL) begin
        final_overload_reg  <= overload | (first_sum > first_limit) | (last_sum > last_limit);
        candidate_spill_reg <= spill_reg;
        candidate_base_reg  <= base_next;
      end
      if (state_reg == STATE_DONE) begin
        done <= 1'b1;
        pass <= ~(|fault_reg) & ~final_overload_reg;
        cause <= fault_reg | {2'b00, final_overload_reg, 2'b00};
        location <= location_reg;
      end
    end
  end

  // Active plan summary
  always @(posedge check_clk) begin
    if (!rst_n) begin
      active_sel_reg   <= 1'b0;
      active_valid_reg <= 1'b0;
      active_spill_reg <= 7'd0;
      active_base_reg  <= 4'd0;
    end else if (take) begin
      active_sel_reg   <= ~active_sel_reg;
      active_valid_reg <= 1'b1;
      active_spill_reg <= candidate_spill_reg;
      active_base_reg  <= candidate_base_reg;
    end
  end

endmodule
