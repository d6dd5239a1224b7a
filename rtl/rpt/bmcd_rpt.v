// Timing reports

module bmcd_rpt (
    clk,
    rst_n,
    s_meas_valid,
    s_meas_type,
    s_meas_cause,
    s_meas_outside,
    s_meas_terminal,
    s_meas_frame,
    s_meas_slot,
    s_meas_time_slot,
    s_meas_offset,
    s_meas_fraction,
    s_meas_frequency,
    frame_start,
    frame_number,
    cfg_period_frames,
    plan_erasing,
    m_report_tvalid,
    m_report_tready,
    m_report_tdata,
    m_report_tlast,
    stat_clear_dropped,
    stat_clear_late,
    stat_clear_lost,
    stat_dropped,
    stat_late,
    stat_lost,
    stat_drop_event
);

  `include "bmcd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_meas_valid;
  input wire [BMCD_TYPE_W-1:0] s_meas_type;
  input wire [BMCD_CAUSE_W-1:0] s_meas_cause;
  input wire s_meas_outside;
  input wire [BMCD_TERMINAL_W-1:0] s_meas_terminal;
  input wire [BMCD_FRAME_W-1:0] s_meas_frame;
  input wire [BMCD_SLOT_W-1:0] s_meas_slot;
  input wire [BMCD_TS_W-1:0] s_meas_time_slot;
  input wire [BMCD_OFFSET_W-1:0] s_meas_offset;
  input wire [BMCD_FRACTION_W-1:0] s_meas_fraction;
  input wire [BMCD_MEAS_FREQ_W-1:0] s_meas_frequency;
  input wire frame_start;
  input wire [BMCD_FRAME_W-1:0] frame_number;
  input wire [BMCD_PERIOD_W-1:0] cfg_period_frames;
  input wire plan_erasing;
  output wire m_report_tvalid;
  input wire m_report_tready;
  output wire [BMCD_REPORT_W-1:0] m_report_tdata;
  output wire m_report_tlast;
  input wire stat_clear_dropped;
  input wire stat_clear_late;
  input wire stat_clear_lost;
  output wire [BMCD_STAT_W-1:0] stat_dropped;
  output wire [BMCD_STAT_W-1:0] stat_late;
  output wire [BMCD_STAT_W-1:0] stat_lost;
  output reg stat_drop_event;

  localparam integer TERMINALS = 1 << BMCD_TERMINAL_W;
  localparam integer LIST_W = BMCD_TERMINAL_W + 1;
  localparam integer ENTRY_W = BMCD_ENTRY_W;
  localparam integer MEAS_W = BMCD_MEAS_W;
  localparam integer INPUT_DEPTH = 32;
  localparam integer INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);
  localparam integer NEXT_DEPTH = 8;
  localparam integer NEXT_COUNT_W = $clog2(NEXT_DEPTH + 1);
  localparam integer RECORD_DEPTH = 16;
  localparam integer RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam integer DELAY_W = 14;
  localparam [DELAY_W-1:0] DRAIN_DELAY = 8192;

  // Input queue
  wire [       MEAS_W-1:0] meas_head;
  wire                     meas_empty;
  wire                     meas_full;
  wire                     meas_pop;
  wire [INPUT_COUNT_W-1:0] meas_count;

  // Clock each queue only when it changes
  wire                     meas_clk;

  bmcd_clock_gate meas_gate (
      .clk        (clk),
      .enable     (~rst_n | s_meas_valid | meas_pop),
      .test_enable(1'b0),
      .gated_clk  (meas_clk)
  );

  bmcd_fifo #(
      .WIDTH(MEAS_W),
      .DEPTH(INPUT_DEPTH)
  ) meas_queue (
      .clk(meas_clk),
      .rst_n(rst_n),
      .push(s_meas_valid),
      .push_data({
        s_meas_type,
        s_meas_cause,
        s_meas_outside,
        s_meas_terminal,
        s_meas_frame,
        s_meas_slot,
        s_meas_time_slot,
        s_meas_offset,
        s_meas_fraction,
        s_meas_frequency
      }),
      .pop(meas_pop),
      .head(meas_head),
      .empty(meas_empty),
      .full(meas_full),
      .count(meas_count)
  );

  // Next-frame queue, for beats of the coming frame that would otherwise hold the input queue
  wire [      MEAS_W-1:0] next_head;
  wire                    next_empty;
  wire                    next_full;
  wire                    next_pop;
  wire [NEXT_COUNT_W-1:0] next_count;
  wire                    take_move;
  reg                     next_due_reg;
  wire                    next_clk;

  bmcd_clock_gate next_gate (
      .clk        (clk),
      .enable     (~rst_n | frame_start | take_move | next_pop),
      .test_enable(1'b0),
      .gated_clk  (next_clk)
  );

  bmcd_fifo #(
      .WIDTH(MEAS_W),
      .DEPTH(NEXT_DEPTH)
  ) next_queue (
      .clk      (next_clk),
      .rst_n    (rst_n),
      .push     (take_move),
      .push_data(meas_head),
      .pop      (next_pop),
      .head     (next_head),
      .empty    (next_empty),
      .full     (next_full),
      .count    (next_count)
  );

  // Make the queued beats due at the next frame start. No beat is moved while one is due, so a
  // move clears the flag left by a frame start that found the queue empty.
  always @(posedge next_clk) begin
    if (!rst_n) begin
      next_due_reg <= 1'b0;
    end else if (frame_start) begin
      next_due_reg <= 1'b1;
    end else if (take_move) begin
      next_due_reg <= 1'b0;
    end
  end

  // Due beats go ahead of the input queue
  wire use_next = next_due_reg && !next_empty;
  wire [MEAS_W-1:0] beat = use_next ? next_head : meas_head;

  wire [BMCD_TYPE_W-1:0] head_type = beat[BMCD_MEAS_TYPE_LSB+:BMCD_TYPE_W];
  wire [BMCD_CAUSE_W-1:0] head_cause = beat[BMCD_MEAS_CAUSE_LSB+:BMCD_CAUSE_W];
  wire head_outside = beat[BMCD_MEAS_OUTSIDE_LSB];
  wire [BMCD_TERMINAL_W-1:0] head_terminal = beat[BMCD_MEAS_TERMINAL_LSB+:BMCD_TERMINAL_W];
  wire [BMCD_FRAME_W-1:0] head_frame = beat[BMCD_MEAS_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_SLOT_W-1:0] head_slot = beat[BMCD_MEAS_SLOT_LSB+:BMCD_SLOT_W];
  wire [BMCD_TS_W-1:0] head_time_slot = beat[BMCD_MEAS_TS_LSB+:BMCD_TS_W];
  wire [BMCD_OFFSET_W-1:0] head_offset = beat[BMCD_MEAS_OFFSET_LSB+:BMCD_OFFSET_W];
  wire [BMCD_FRACTION_W-1:0] head_fraction = beat[BMCD_MEAS_FRACTION_LSB+:BMCD_FRACTION_W];
  wire [BMCD_MEAS_FREQ_W-1:0] head_frequency = beat[BMCD_MEAS_FREQ_LSB+:BMCD_MEAS_FREQ_W];

  // Correction periods
  reg started_reg;
  reg fill_bank_reg;
  reg [BMCD_PERIOD_W-1:0] frames_reg;
  reg [BMCD_PERIOD_W-1:0] period_frames_reg;
  reg [BMCD_FRAME_W-1:0] first_frame_reg[0:1];
  reg [BMCD_FRAME_W-1:0] current_frame_reg;
  reg [BMCD_PERIOD_W-1:0] closed_frames_reg;
  reg closed_reg;
  reg pending_reg;
  reg [DELAY_W-1:0] delay_reg;

  localparam [BMCD_PERIOD_W-1:0] PERIOD_MAX = 128;
  localparam [BMCD_PERIOD_W-1:0] PERIOD_ONE = 1;
  localparam [BMCD_PERIOD_W-1:0] FRAMES_MAX = {BMCD_PERIOD_W{1'b1}};
  localparam [BMCD_FRAME_W-1:0] AGE_COMING = {BMCD_FRAME_W{1'b1}};

  wire [BMCD_PERIOD_W-1:0] period_frames = (cfg_period_frames == {BMCD_PERIOD_W{1'b0}}) ? PERIOD_ONE :
                                           (cfg_period_frames > PERIOD_MAX) ? PERIOD_MAX :
                                           cfg_period_frames;

  // A period runs on while the other bank is undrained, so a period always opens in an empty bank
  wire period_end = started_reg && frame_start && (frames_reg >= period_frames_reg) && !pending_reg;
  wire open_bank = fill_bank_reg;
  wire closed_bank = ~fill_bank_reg;

  // Drain control, driven further down
  reg drain_active_reg;
  wire drain_start;
  wire drain_finish;

  // Clock the period registers only at frame starts and drain edges
  wire period_clk;
  wire delay_reload = period_end || (plan_erasing && closed_reg);
  wire delay_running = delay_reg != {DELAY_W{1'b0}};
  wire delay_clk;

  bmcd_clock_gate period_gate (
      .clk        (clk),
      .enable     (~rst_n | frame_start | drain_start | drain_finish),
      .test_enable(1'b0),
      .gated_clk  (period_clk)
  );

  bmcd_clock_gate delay_gate (
      .clk        (clk),
      .enable     (~rst_n | delay_reload | delay_running),
      .test_enable(1'b0),
      .gated_clk  (delay_clk)
  );

  always @(posedge period_clk) begin
    if (!rst_n) begin
      started_reg        <= 1'b0;
      fill_bank_reg      <= 1'b0;
      frames_reg         <= {BMCD_PERIOD_W{1'b0}};
      period_frames_reg  <= PERIOD_ONE;
      closed_reg         <= 1'b0;
      pending_reg        <= 1'b0;
      first_frame_reg[0] <= {BMCD_FRAME_W{1'b0}};
      first_frame_reg[1] <= {BMCD_FRAME_W{1'b0}};
      current_frame_reg  <= {BMCD_FRAME_W{1'b0}};
      closed_frames_reg  <= {BMCD_PERIOD_W{1'b0}};
    end else begin
      if (frame_start) current_frame_reg <= frame_number;
      if (frame_start && !started_reg) begin
        started_reg <= 1'b1;
        fill_bank_reg <= 1'b0;
        frames_reg <= PERIOD_ONE;
        period_frames_reg <= period_frames;
        first_frame_reg[0] <= frame_number;
      end else if (period_end) begin
        fill_bank_reg <= closed_bank;
        frames_reg <= PERIOD_ONE;
        period_frames_reg <= period_frames;
        first_frame_reg[closed_bank] <= frame_number;
        closed_frames_reg <= frames_reg;
        closed_reg <= 1'b1;
        pending_reg <= 1'b1;
      end else if (frame_start) begin
        if (frames_reg != FRAMES_MAX) begin
          frames_reg <= frames_reg + 8'd1;
        end
        if (closed_frames_reg != FRAMES_MAX) begin
          closed_frames_reg <= closed_frames_reg + 8'd1;
        end
      end
      if (drain_start) closed_reg <= 1'b0;
      if (drain_finish) pending_reg <= 1'b0;
    end
  end

  // Restart the drain delay at the period end and in every cycle of an erasure run, because
  // the run's misses of the closed period can arrive long after the period has ended
  always @(posedge delay_clk) begin
    if (!rst_n) begin
      delay_reg <= {DELAY_W{1'b0}};
    end else if (delay_reload) begin
      delay_reg <= DRAIN_DELAY;
    end else if (delay_running) begin
      delay_reg <= delay_reg - 1'b1;
    end
  end

  // Bank of the head beat, from its age in frame starts. frames_reg holds the frames run by the
  // open period and closed_frames_reg the frame starts since the closed period's first frame,
  // both stopping at 255. A beat that fails the open test is at least as old as the closed
  // period's last frame, so the closed test needs no lower bound.
  wire [BMCD_FRAME_W-1:0] head_age = current_frame_reg - head_frame;
  wire in_open = started_reg && (head_age < frames_reg);
  wire in_closed = closed_reg && (head_age <= closed_frames_reg);
  wire target_bank = in_open ? open_bank : closed_bank;

  // Keep a beat of the coming frame until its frame_start has counted
  wire head_coming = started_reg && (head_age == AGE_COMING);
  wire head_late = !in_open && !in_closed && !head_coming;

  // Reset sweep of both banks
  reg sweep_reg;
  reg [BMCD_TERMINAL_W-1:0] sweep_address_reg;
  wire sweep_clk;

  bmcd_clock_gate sweep_gate (
      .clk        (clk),
      .enable     (~rst_n | sweep_reg),
      .test_enable(1'b0),
      .gated_clk  (sweep_clk)
  );

  always @(posedge sweep_clk) begin
    if (!rst_n) begin
      sweep_reg         <= 1'b1;
      sweep_address_reg <= {BMCD_TERMINAL_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_address_reg <= sweep_address_reg + 1'b1;
      if (sweep_address_reg == {BMCD_TERMINAL_W{1'b1}}) sweep_reg <= 1'b0;
    end
  end

  // Read-modify-write of one entry
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_READ = 2'd1;
  localparam [1:0] STATE_WRITE = 2'd2;
  localparam [BMCD_COUNT_W-1:0] COUNT_FULL = {BMCD_COUNT_W{1'b1}};
  localparam [BMCD_COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer EXTEND_W = BMCD_SUM_W - BMCD_FRACTION_W;

  reg [1:0] state_reg;
  reg work_bank_reg;
  reg [BMCD_TERMINAL_W-1:0] work_terminal_reg;
  reg [BMCD_CAUSE_W-1:0] work_cause_reg;
  reg [BMCD_FRACTION_W-1:0] work_fraction_reg;
  reg [BMCD_MEAS_FREQ_W-1:0] work_frequency_reg;
  reg [ENTRY_W-1:0] work_entry_reg;
  reg work_new_reg;
  reg [LIST_W-1:0] list_count_reg[0:1];

  wire [ENTRY_W-1:0] entry_read_data[0:1];
  wire [ENTRY_W-1:0] old_entry = entry_read_data[work_bank_reg];
  wire [BMCD_FRACTION_W-1:0] old_first = old_entry[BMCD_ENTRY_FIRST_LSB+:BMCD_FRACTION_W];
  wire [BMCD_SUM_W-1:0] old_differences = old_entry[BMCD_ENTRY_DIFF_LSB+:BMCD_SUM_W];
  wire [BMCD_SUM_W-1:0] old_frequencies = old_entry[BMCD_ENTRY_FREQ_LSB+:BMCD_SUM_W];
  wire [BMCD_COUNT_W-1:0] old_count = old_entry[BMCD_ENTRY_COUNT_LSB+:BMCD_COUNT_W];
  wire [BMCD_COUNT_W-1:0] old_missed = old_entry[BMCD_ENTRY_MISSED_LSB+:BMCD_COUNT_W];
  wire [BMCD_FRACTION_W-1:0] wrapped = work_fraction_reg - old_first;
  wire [BMCD_SUM_W-1:0] wrapped_wide = {{EXTEND_W{wrapped[BMCD_FRACTION_W-1]}}, wrapped};
  wire [BMCD_SUM_W-1:0] frequency_wide = {
    {EXTEND_W{work_frequency_reg[BMCD_MEAS_FREQ_W-1]}}, work_frequency_reg
  };

  wire drain_record_valid;
  wire [BMCD_RECORD_W-1:0] drain_record;
  wire record_full;

  // Acquisition records take every second cycle at most, and each one holds the drain back
  reg acquisition_taken_reg;
  wire hold_records;

  wire engine_ready = !sweep_reg && state_reg == STATE_IDLE && (use_next || !meas_empty);
  wire head_acquisition = (head_type == BMCD_TYPE_ACQ);
  wire take_acquisition = engine_ready && head_acquisition && !drain_record_valid &&
                          !acquisition_taken_reg && !hold_records;
  wire take_late = engine_ready && !head_acquisition && head_late;
  wire take_sync = engine_ready && !head_acquisition && !head_late && !head_coming;

  assign take_move = engine_ready && !head_acquisition && head_coming && !next_full;
  assign meas_pop  = !use_next && (take_acquisition || take_late || take_sync || take_move);
  assign next_pop  = use_next && (take_late || take_sync);

  // Clock the engine only while it works on a beat
  wire engine_busy = take_sync || take_acquisition || acquisition_taken_reg ||
                     state_reg != STATE_IDLE;
  wire engine_clk;
  wire work_clk;
  wire entry_clk;

  bmcd_clock_gate engine_gate (
      .clk        (clk),
      .enable     (~rst_n | engine_busy | drain_finish),
      .test_enable(1'b0),
      .gated_clk  (engine_clk)
  );

  bmcd_clock_gate work_gate (
      .clk        (clk),
      .enable     (take_sync),
      .test_enable(1'b0),
      .gated_clk  (work_clk)
  );

  bmcd_clock_gate entry_gate (
      .clk        (clk),
      .enable     (state_reg == STATE_READ),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
  );

  always @(posedge engine_clk) begin
    if (!rst_n) begin
      acquisition_taken_reg <= 1'b0;
    end else begin
      acquisition_taken_reg <= take_acquisition;
    end
  end

  always @(posedge engine_clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      list_count_reg[0] <= {LIST_W{1'b0}};
      list_count_reg[1] <= {LIST_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: if (take_sync) state_reg <= STATE_READ;
        STATE_READ: state_reg <= STATE_WRITE;
        default: begin
          state_reg <= STATE_IDLE;
          if (work_new_reg) list_count_reg[work_bank_reg] <= list_count_reg[work_bank_reg] + 1'b1;
        end
      endcase
      if (drain_finish) list_count_reg[closed_bank] <= {LIST_W{1'b0}};
    end
  end

  always @(posedge work_clk) begin
    work_bank_reg      <= target_bank;
    work_terminal_reg  <= head_terminal;
    work_cause_reg     <= head_cause;
    work_fraction_reg  <= head_fraction;
    work_frequency_reg <= head_frequency;
  end

  // New entry from the old one
  always @(posedge entry_clk) begin
    work_new_reg   <= (old_count == {BMCD_COUNT_W{1'b0}}) && (old_missed == {BMCD_COUNT_W{1'b0}});
    work_entry_reg <= old_entry;
    if (work_cause_reg != BMCD_CAUSE_NONE) begin
      work_entry_reg[BMCD_ENTRY_MISSED_LSB+:BMCD_COUNT_W] <= (old_missed == COUNT_FULL) ?
          old_missed : old_missed + 1'b1;
      work_entry_reg[BMCD_ENTRY_CAUSE_LSB+:BMCD_CAUSE_W] <= work_cause_reg;
    end else if (old_count == {BMCD_COUNT_W{1'b0}}) begin
      work_entry_reg[BMCD_ENTRY_FIRST_LSB+:BMCD_FRACTION_W] <= work_fraction_reg;
      work_entry_reg[BMCD_ENTRY_DIFF_LSB+:BMCD_SUM_W]       <= {BMCD_SUM_W{1'b0}};
      work_entry_reg[BMCD_ENTRY_FREQ_LSB+:BMCD_SUM_W]       <= frequency_wide;
      work_entry_reg[BMCD_ENTRY_COUNT_LSB+:BMCD_COUNT_W]    <= COUNT_ONE;
    end else if (old_count != COUNT_FULL) begin
      work_entry_reg[BMCD_ENTRY_DIFF_LSB+:BMCD_SUM_W] <= old_differences + wrapped_wide;
      work_entry_reg[BMCD_ENTRY_FREQ_LSB+:BMCD_SUM_W] <= old_frequencies + frequency_wide;
      work_entry_reg[BMCD_ENTRY_COUNT_LSB+:BMCD_COUNT_W] <= old_count + 1'b1;
    end
  end

  // Drain list reads every second cycle
  reg drain_phase_reg;
  reg [LIST_W-1:0] drain_index_reg;
  reg [LIST_W-1:0] drain_count_reg;
  reg list_valid_reg;
  reg entry_valid_reg;
  reg [BMCD_TERMINAL_W-1:0] entry_terminal_reg;

  wire drain_ready = closed_reg && !delay_running;
  wire engine_on_closed = (state_reg != STATE_IDLE) && (work_bank_reg == closed_bank);
  wire take_closed = take_sync && (target_bank == closed_bank);
  wire record_slot_free = !take_acquisition && !acquisition_taken_reg;
  wire list_issue = drain_active_reg && !drain_phase_reg && (drain_index_reg < drain_count_reg) &&
                    record_slot_free && !hold_records;
  wire [BMCD_TERMINAL_W-1:0] list_read_data[0:1];

  assign drain_start = drain_ready && !engine_on_closed && !take_closed;
  assign drain_finish = drain_active_reg && (drain_index_reg >= drain_count_reg) && !list_valid_reg &&
                        !entry_valid_reg;

  // Clock the drain only while it runs
  // Its list and entry reads are done before drain_active_reg falls, and the
  // gate closes with that flag.
  wire drain_clk;

  bmcd_clock_gate drain_gate (
      .clk        (clk),
      .enable     (~rst_n | drain_start | drain_active_reg),
      .test_enable(1'b0),
      .gated_clk  (drain_clk)
  );

  always @(posedge drain_clk) begin
    if (!rst_n) begin
      drain_active_reg <= 1'b0;
      drain_phase_reg  <= 1'b0;
      drain_index_reg  <= {LIST_W{1'b0}};
      drain_count_reg  <= {LIST_W{1'b0}};
      list_valid_reg   <= 1'b0;
      entry_valid_reg  <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_active_reg <= 1'b1;
        drain_phase_reg  <= 1'b0;
        drain_index_reg  <= {LIST_W{1'b0}};
        drain_count_reg  <= list_count_reg[closed_bank];
      end else if (drain_finish) begin
        drain_active_reg <= 1'b0;
      end else if (drain_active_reg) begin
        drain_phase_reg <= ~drain_phase_reg;
        if (list_issue) drain_index_reg <= drain_index_reg + 1'b1;
      end
      list_valid_reg  <= list_issue;
      entry_valid_reg <= list_valid_reg;
    end
  end

  always @(posedge drain_clk) begin
    if (list_valid_reg) entry_terminal_reg <= list_read_data[closed_bank];
  end

  // Bank ports
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire drain_here = drain_active_reg && closed_bank == bank;
      wire engine_read = take_sync && target_bank == bank;
      wire engine_write = state_reg == STATE_WRITE && work_bank_reg == bank;
      wire entry_enable = sweep_reg || (drain_here && (list_valid_reg || entry_valid_reg)) ||
                          engine_read || engine_write;
      wire entry_write = sweep_reg || (drain_here && entry_valid_reg) || engine_write;
      wire [BMCD_TERMINAL_W-1:0] entry_address = sweep_reg ? sweep_address_reg :
                                                 drain_here && list_valid_reg ? list_read_data[bank] :
                                                 drain_here && entry_valid_reg ? entry_terminal_reg :
                                                 engine_read ? head_terminal : work_terminal_reg;
      wire [ENTRY_W-1:0] entry_write_data = (sweep_reg || drain_here) ? {ENTRY_W{1'b0}} : work_entry_reg;
      wire list_append = engine_write && work_new_reg;
      wire list_enable = (drain_here && list_issue) || list_append;
      wire [BMCD_TERMINAL_W-1:0] list_address = list_append ?
          list_count_reg[bank][BMCD_TERMINAL_W-1:0] : drain_index_reg[BMCD_TERMINAL_W-1:0];

      bmcd_ram_sp #(
          .DEPTH     (TERMINALS),
          .WIDTH     (ENTRY_W),
          .OUTPUT_REG(0)
      ) entries (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (entry_enable),
          .write     (entry_write),
          .address   (entry_address),
          .write_data(entry_write_data),
          .read_data (entry_read_data[bank])
      );

      bmcd_ram_sp #(
          .DEPTH     (TERMINALS),
          .WIDTH     (BMCD_TERMINAL_W),
          .OUTPUT_REG(0)
      ) touched (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (list_enable),
          .write     (list_append),
          .address   (list_address),
          .write_data(work_terminal_reg),
          .read_data (list_read_data[bank])
      );
    end
  endgenerate

  // Averages
  bmcd_rpt_drain averaging (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (entry_valid_reg),
      .s_terminal(entry_terminal_reg),
      .s_frame   (first_frame_reg[closed_bank]),
      .s_entry   (entry_read_data[closed_bank]),
      .m_valid   (drain_record_valid),
      .m_record  (drain_record)
  );

  // Record queue, the drain goes first
  reg [BMCD_RECORD_W-1:0] acquisition_record;

  always @(*) begin
    acquisition_record = {BMCD_RECORD_W{1'b0}};
    acquisition_record[BMCD_REC_KIND_LSB+:2] = BMCD_RECORD_ACQ;
    acquisition_record[BMCD_REC_TERMINAL_LSB+:BMCD_TERMINAL_W] = head_terminal;
    acquisition_record[BMCD_REC_FRAME_LSB+:BMCD_FRAME_W] = head_frame;
    acquisition_record[BMCD_REC_CAUSE_LSB+:BMCD_CAUSE_W] = head_cause;
    acquisition_record[BMCD_REC_OUTSIDE_LSB] = head_outside;
    acquisition_record[BMCD_REC_SLOT_LSB+:BMCD_SLOT_W] = head_slot;
    acquisition_record[BMCD_REC_TS_LSB+:BMCD_TS_W] = head_time_slot;
    acquisition_record[BMCD_REC_FRACTION_LSB+:BMCD_FRACTION_W] = head_fraction;
    acquisition_record[BMCD_REC_FREQ_LSB+:BMCD_MEAS_FREQ_W] = head_frequency;
    acquisition_record[BMCD_REC_OFFSET_LSB+:BMCD_OFFSET_W] = head_offset;
  end

  // While the formatter takes records, new ones wait for room instead of being dropped
  localparam integer FLIGHT_W = 3;
  localparam integer ROOM_W = RECORD_COUNT_W + 1;

  reg [FLIGHT_W-1:0] drain_flight_reg;
  reg tready_reg;
  wire [RECORD_COUNT_W-1:0] record_count;
  wire [ROOM_W-1:0] record_demand = {1'b0, record_count} +
                                    {{(ROOM_W - FLIGHT_W) {1'b0}}, drain_flight_reg};

  assign hold_records = tready_reg && (record_demand >= RECORD_DEPTH[ROOM_W-1:0]);

  wire record_push = drain_record_valid || take_acquisition;
  wire [BMCD_RECORD_W-1:0] record_data = drain_record_valid ? drain_record : acquisition_record;
  wire [BMCD_RECORD_W-1:0] record_head;
  wire record_empty;
  reg beat_reg;
  wire record_pop = m_report_tvalid && m_report_tready && beat_reg;
  wire dropped = record_push && record_full;

  wire record_clk;

  bmcd_clock_gate record_gate (
      .clk        (clk),
      .enable     (~rst_n | record_push | record_pop),
      .test_enable(1'b0),
      .gated_clk  (record_clk)
  );

  bmcd_fifo #(
      .WIDTH(BMCD_RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) record_queue (
      .clk      (record_clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(record_data),
      .pop      (record_pop),
      .head     (record_head),
      .empty    (record_empty),
      .full     (record_full),
      .count    (record_count)
  );

  // Clock the output state only when a flag or count can change
  wire status_change = list_issue || drain_record_valid || (m_report_tready != tready_reg) ||
                       (m_report_tvalid && m_report_tready) || dropped || stat_drop_event;
  wire status_clk;

  bmcd_clock_gate status_gate (
      .clk        (clk),
      .enable     (~rst_n | status_change),
      .test_enable(1'b0),
      .gated_clk  (status_clk)
  );

  always @(posedge status_clk) begin
    if (!rst_n) begin
      drain_flight_reg <= {FLIGHT_W{1'b0}};
      tready_reg       <= 1'b0;
      beat_reg         <= 1'b0;
      stat_drop_event  <= 1'b0;
    end else begin
      drain_flight_reg <= drain_flight_reg + list_issue - drain_record_valid;
      tready_reg       <= m_report_tready;
      if (m_report_tvalid && m_report_tready) beat_reg <= ~beat_reg;
      stat_drop_event <= dropped;
    end
  end

  // No transfer is offered while in reset
  assign m_report_tvalid = rst_n & !record_empty;
  assign m_report_tdata  = beat_reg ? record_head[BMCD_REPORT_W+:BMCD_REPORT_W] :
                                      record_head[BMCD_REPORT_W-1:0];
  assign m_report_tlast = beat_reg;

  // Queue levels are watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{meas_count, next_count, record_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // Counters, clocked only on a count or a clear
  wire lost = s_meas_valid && meas_full;
  wire dropped_clk;
  wire late_clk;
  wire lost_clk;

  bmcd_clock_gate dropped_gate (
      .clk        (clk),
      .enable     (~rst_n | stat_clear_dropped | dropped),
      .test_enable(1'b0),
      .gated_clk  (dropped_clk)
  );

  bmcd_clock_gate late_gate (
      .clk        (clk),
      .enable     (~rst_n | stat_clear_late | take_late),
      .test_enable(1'b0),
      .gated_clk  (late_clk)
  );

  bmcd_clock_gate lost_gate (
      .clk        (clk),
      .enable     (~rst_n | stat_clear_lost | lost),
      .test_enable(1'b0),
      .gated_clk  (lost_clk)
  );

  bmcd_counter dropped_counter (
      .clk      (dropped_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_dropped),
      .increment({1'b0, dropped}),
      .count    (stat_dropped)
  );

  bmcd_counter late_counter (
      .clk      (late_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_late),
      .increment({1'b0, take_late}),
      .count    (stat_late)
  );

  bmcd_counter lost_counter (
      .clk      (lost_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_lost),
      .increment({1'b0, lost}),
      .count    (stat_lost)
  );

endmodule
