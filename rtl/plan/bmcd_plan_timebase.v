// Plan time base

module bmcd_plan_timebase #(
    parameter integer ISSUE_OFFSET = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frame_strobe,
    input  wire        settings_swap,
    input  wire [ 5:0] swap_n_ts,
    input  wire [ 9:0] swap_l_ts,
    input  wire        early_settings,
    input  wire [ 5:0] early_n_ts,
    input  wire [ 9:0] early_l_ts,
    output wire        tick_last,
    output wire [25:0] tick_tag,
    output reg         locked_reg,
    output reg         missed_reg,
    output reg  [ 7:0] frame_reg,
    output reg  [ 4:0] ts_reg,
    output reg  [ 5:0] n_ts_reg,
    output reg  [ 9:0] l_ts_reg,
    output reg  [12:0] abs_unit_reg,
    output reg         event_frame_start_reg,
    output reg         event_relock_reg,
    output reg         event_missing_reg,
    output reg         event_early_reg,
    output reg         event_late_reg,
    output reg         event_unit_start_reg,
    output reg         event_issue_reg,
    output reg         event_cutoff_reg,
    output reg  [ 7:0] event_frame_reg,
    output reg  [ 4:0] event_ts_reg,
    output reg  [12:0] event_abs_unit_reg,
    output wire [71:0] frame_lengths
);

  `include "bmcd_defs.vh"

  localparam [5:0] N_TS_RESET = 6'd16;
  localparam [BMCD_LTS_W-1:0] L_TS_RESET = 10'd64;
  localparam integer LAST_PHASE_VALUE = BMCD_TICK_CYCLES - 1;
  localparam integer LAST_TICK_VALUE = BMCD_UNIT_TICKS - 1;
  localparam [5:0] LAST_PHASE = LAST_PHASE_VALUE[5:0];
  localparam [5:0] TICK_PHASE = BMCD_TICK_POINT[5:0];
  localparam [2:0] LAST_TICK = LAST_TICK_VALUE[2:0];
  localparam [9:0] ISSUE_UNIT = ISSUE_OFFSET[9:0];

  reg  [             5:0] phase_reg;
  reg  [             2:0] unit_tick_reg;
  reg  [  BMCD_LTS_W-1:0] unit_reg;
  reg  [ BMCD_TICK_W-1:0] tick_reg;
  reg                     tick_due_reg;
  reg  [             5:0] since_tick_reg;

  wire                    expected;
  wire                    relock;
  wire                    first_strobe;
  wire                    frame_start;
  wire [             5:0] phase;
  wire [             2:0] unit_tick;
  wire [  BMCD_LTS_W-1:0] unit;
  wire [   BMCD_TS_W-1:0] ts;
  wire [ BMCD_TICK_W-1:0] tick;
  wire [BMCD_FRAME_W-1:0] frame;
  wire                    tick_end;
  wire                    unit_end;
  wire                    ts_end;
  wire                    frame_end;
  wire                    unit_start;
  wire [             5:0] phase_next;
  wire                    count_enable;
  wire                    count_clk;

  // Classify the strobe
  assign expected = locked_reg & (phase_reg == 6'd0) & (unit_tick_reg == 3'd0) &
      (unit_reg == {BMCD_LTS_W{1'b0}}) & (ts_reg == {BMCD_TS_W{1'b0}});
  assign relock = locked_reg & frame_strobe & ~expected;
  assign first_strobe = ~locked_reg & frame_strobe;
  assign frame_start = first_strobe | relock | expected;

  // State of the sample at the port
  assign phase = (relock | first_strobe) ? 6'd0 : phase_reg;
  assign unit_tick = (relock | first_strobe) ? 3'd0 : unit_tick_reg;
  assign unit = (relock | first_strobe) ? {BMCD_LTS_W{1'b0}} : unit_reg;
  assign ts = (relock | first_strobe) ? {BMCD_TS_W{1'b0}} : ts_reg;
  assign tick = (relock | first_strobe) ? {BMCD_TICK_W{1'b0}} : tick_reg;
  assign frame = first_strobe ? {BMCD_FRAME_W{1'b0}} : (relock ? frame_reg + 1'b1 : frame_reg);

  assign tick_end = phase == LAST_PHASE;
  assign unit_end = tick_end & (unit_tick == LAST_TICK);
  assign ts_end = unit_end & (unit == l_ts_reg - 1'b1);
  assign frame_end = ts_end & ({1'b0, ts} == n_ts_reg - 1'b1);
  assign unit_start = (phase == 6'd0) & (unit_tick == 3'd0);
  assign phase_next = tick_end ? 6'd0 : phase + 1'b1;

  // Tick output, cancelled by a re-lock strobe
  // A tick closer than 40 cycles to the previous one is dropped, because the
  // FFT cannot take it. Only tick 0 after a re-lock can be that close.
  assign tick_last = tick_due_reg & ~frame_strobe & (since_tick_reg >= LAST_PHASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_tick_reg <= LAST_PHASE;
    end else if (tick_last) begin
      since_tick_reg <= 6'd0;
    end else if (since_tick_reg != LAST_PHASE) begin
      since_tick_reg <= since_tick_reg + 1'b1;
    end
  end
  assign tick_tag = {frame_reg, tick_reg};

  // Cycle within the tick
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 6'd0;
      tick_due_reg <= 1'b0;
    end else if (locked_reg | frame_strobe) begin
      phase_reg <= phase_next;
      tick_due_reg <= phase_next == TICK_PHASE;
    end
  end

  // Clock the slower counters at tick ends, strobes and phase 0
  // The event positions copy the counters one cycle later, which is phase 0
  // after a tick end and the strobe cycle itself after a re-lock.
  assign count_enable = ~rst_n | frame_strobe |
      (locked_reg & ((phase_reg == LAST_PHASE) | (phase_reg == 6'd0)));

  bmcd_clock_gate count_gate (
      .clk        (clk),
      .enable     (count_enable),
      .test_enable(1'b0),
      .gated_clk  (count_clk)
  );

  // Counters
  always @(posedge count_clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      missed_reg <= 1'b0;
      unit_tick_reg <= 3'd0;
      unit_reg <= {BMCD_LTS_W{1'b0}};
      ts_reg <= {BMCD_TS_W{1'b0}};
      tick_reg <= {BMCD_TICK_W{1'b0}};
      frame_reg <= {BMCD_FRAME_W{1'b0}};
      abs_unit_reg <= 13'd0;
    end else if (locked_reg | frame_strobe) begin
      locked_reg <= 1'b1;
      if (tick_end) begin
        unit_tick_reg <= unit_tick + 1'b1;
      end else begin
        unit_tick_reg <= unit_tick;
      end
      if (frame_end) begin
        unit_reg <= {BMCD_LTS_W{1'b0}};
        ts_reg <= {BMCD_TS_W{1'b0}};
        tick_reg <= {BMCD_TICK_W{1'b0}};
        frame_reg <= frame + 1'b1;
      end else begin
        frame_reg <= frame;
        if (ts_end) begin
          unit_reg <= {BMCD_LTS_W{1'b0}};
          ts_reg   <= ts + 1'b1;
        end else if (unit_end) begin
          unit_reg <= unit + 1'b1;
          ts_reg   <= ts;
        end else begin
          unit_reg <= unit;
          ts_reg   <= ts;
        end
        if (tick_end) begin
          tick_reg <= tick + 1'b1;
        end else begin
          tick_reg <= tick;
        end
      end
      if (unit_start & locked_reg & ~first_strobe) begin
        abs_unit_reg <= abs_unit_reg + 1'b1;
      end
      if (expected) begin
        missed_reg <= ~frame_strobe;
      end else if (relock) begin
        missed_reg <= 1'b0;
      end
    end
  end

  // Frame settings, loaded at every frame start
  // A re-lock loads them in its own cycle, because the counters of the
  // strobe cycle never compare against the settings. Frame 0 takes the
  // settings of a commit that has already passed, because a frame run at
  // the reset settings would be cut by the next strobe before its cutoff.
  always @(posedge count_clk) begin
    if (!rst_n) begin
      n_ts_reg <= N_TS_RESET;
      l_ts_reg <= L_TS_RESET;
    end else if ((frame_end | relock) & settings_swap) begin
      n_ts_reg <= swap_n_ts;
      l_ts_reg <= swap_l_ts;
    end else if (first_strobe & early_settings) begin
      n_ts_reg <= early_n_ts;
      l_ts_reg <= early_l_ts;
    end
  end

  // Registered events
  always @(posedge clk) begin
    if (!rst_n) begin
      event_frame_start_reg <= 1'b0;
      event_relock_reg <= 1'b0;
      event_missing_reg <= 1'b0;
      event_early_reg <= 1'b0;
      event_late_reg <= 1'b0;
      event_unit_start_reg <= 1'b0;
      event_issue_reg <= 1'b0;
      event_cutoff_reg <= 1'b0;
    end else begin
      event_frame_start_reg <= frame_start;
      event_relock_reg <= relock;
      event_missing_reg <= expected & ~frame_strobe;
      event_early_reg <= relock & ~missed_reg;
      event_late_reg <= relock & missed_reg;
      event_unit_start_reg <= (locked_reg | frame_strobe) & unit_start;
      event_issue_reg <= (locked_reg | frame_strobe) & unit_start & (unit == ISSUE_UNIT);
      event_cutoff_reg <= (locked_reg | frame_strobe) & unit_start & (unit == ISSUE_UNIT) &
          ({1'b0, ts} == n_ts_reg - 1'b1);
    end
  end

  // Lengths of the frames in flight, by frame number modulo 4
  // The entry after the frame in progress follows a taken commit at once,
  // because the descriptors of that frame's time slot 0 leave before it starts.
  wire [BMCD_TICK_W-4:0] active_units = n_ts_reg * l_ts_reg;
  wire [BMCD_TICK_W-4:0] swap_units = swap_n_ts * swap_l_ts;
  wire [BMCD_TICK_W-1:0] active_length = {active_units, 3'b000};
  wire [BMCD_TICK_W-1:0] next_length = settings_swap ? {swap_units, 3'b000} : active_length;
  wire [BMCD_LENGTH_INDEX_W-1:0] this_entry = frame_reg[BMCD_LENGTH_INDEX_W-1:0];
  wire [BMCD_LENGTH_INDEX_W-1:0] next_entry = this_entry + 1'b1;
  reg [BMCD_TICK_W-1:0] length_reg[0:BMCD_LENGTH_FRAMES-1];
  reg swap_seen_reg;
  wire length_clk;
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      swap_seen_reg <= 1'b0;
    end else begin
      swap_seen_reg <= settings_swap;
    end
  end

  bmcd_clock_gate length_gate (
      .clk        (clk),
      .enable     (~rst_n | event_frame_start_reg | (settings_swap ^ swap_seen_reg)),
      .test_enable(1'b0),
      .gated_clk  (length_clk)
  );

  always @(posedge length_clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < BMCD_LENGTH_FRAMES; entry = entry + 1) begin
        length_reg[entry] <= {BMCD_TICK_W{1'b0}};
      end
    end else begin
      length_reg[this_entry] <= active_length;
      length_reg[next_entry] <= next_length;
    end
  end

  genvar frame_entry;
  generate
    for (
        frame_entry = 0; frame_entry < BMCD_LENGTH_FRAMES; frame_entry = frame_entry + 1
    ) begin : lengths
      assign frame_lengths[frame_entry*BMCD_TICK_W+:BMCD_TICK_W] = length_reg[frame_entry];
    end
  endgenerate

  // Position of the events
  always @(posedge count_clk) begin
    if (!rst_n) begin
      event_frame_reg <= {BMCD_FRAME_W{1'b0}};
      event_ts_reg <= {BMCD_TS_W{1'b0}};
      event_abs_unit_reg <= 13'd0;
    end else begin
      event_frame_reg <= frame;
      event_ts_reg <= ts;
      event_abs_unit_reg <= (unit_start & locked_reg & ~first_strobe) ?
          abs_unit_reg + 1'b1 : abs_unit_reg;
    end
  end

endmodule
