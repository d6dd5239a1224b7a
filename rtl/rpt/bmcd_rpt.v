// Timing reports

module bmcd_rpt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_meas_valid,
    input  wire [ 1:0] s_meas_type,
    input  wire [ 2:0] s_meas_cause,
    input  wire        s_meas_outside,
    input  wire [11:0] s_meas_terminal,
    input  wire [ 7:0] s_meas_frame,
    input  wire [ 5:0] s_meas_slot,
    input  wire [ 4:0] s_meas_time_slot,
    input  wire [ 4:0] s_meas_offset,
    input  wire [15:0] s_meas_fraction,
    input  wire [15:0] s_meas_frequency,
    input  wire        frame_start,
    input  wire [ 7:0] frame_number,
    input  wire [ 7:0] cfg_period_frames,
    output wire        m_report_tvalid,
    input  wire        m_report_tready,
    output wire [63:0] m_report_tdata,
    output wire        m_report_tlast,
    input  wire        stat_clear_dropped,
    input  wire        stat_clear_late,
    input  wire        stat_clear_lost,
    output wire [31:0] stat_dropped,
    output wire [31:0] stat_late,
    output wire [31:0] stat_lost,
    output reg         stat_drop_event
);

  `include "bmcd_defs.vh"

  localparam integer TERMINALS = 4096;
  localparam integer ENTRY_W = 83;
  localparam integer MEAS_W = 74;
  localparam integer INPUT_DEPTH = 32;
  localparam integer RECORD_DEPTH = 16;
  localparam [13:0] DRAIN_DELAY = 14'd8192;
  localparam [1:0] KIND_ACQUISITION = 2'd2;

  // Input queue
  wire [MEAS_W-1:0] meas_head;
  wire              meas_empty;
  wire              meas_full;
  wire              meas_pop;
  wire [       5:0] meas_count;

  bmcd_fifo #(
      .WIDTH(MEAS_W),
      .DEPTH(INPUT_DEPTH)
  ) meas_queue (
      .clk(clk),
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

  wire [1:0] head_type = meas_head[73:72];
  wire [2:0] head_cause = meas_head[71:69];
  wire head_outside = meas_head[68];
  wire [11:0] head_terminal = meas_head[67:56];
  wire [7:0] head_frame = meas_head[55:48];
  wire [5:0] head_slot = meas_head[47:42];
  wire [4:0] head_time_slot = meas_head[41:37];
  wire [4:0] head_offset = meas_head[36:32];
  wire [15:0] head_fraction = meas_head[31:16];
  wire [15:0] head_frequency = meas_head[15:0];

  // Correction periods
  reg started_reg;
  reg fill_bank_reg;
  reg [7:0] frames_reg;
  reg [7:0] period_frames_reg;
  reg [7:0] first_frame_reg[0:1];
  reg [7:0] last_frame_reg[0:1];
  reg [1:0] closed_reg;
  reg [1:0] pending_reg;
  reg [13:0] delay_reg[0:1];

  wire [ 7:0] period_frames = (cfg_period_frames == 8'd0) ? 8'd1 :
                              (cfg_period_frames > 8'd128) ? 8'd128 : cfg_period_frames;
  wire period_end = started_reg && frame_start && (frames_reg >= period_frames_reg);
  wire open_bank = fill_bank_reg;
  wire closed_bank = ~fill_bank_reg;

  // Drain control, driven further down
  reg drain_active_reg;
  reg drain_bank_reg;
  wire drain_start;
  wire drain_finish;
  wire start_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg        <= 1'b0;
      fill_bank_reg      <= 1'b0;
      frames_reg         <= 8'd0;
      period_frames_reg  <= 8'd1;
      closed_reg         <= 2'b00;
      pending_reg        <= 2'b00;
      delay_reg[0]       <= 14'd0;
      delay_reg[1]       <= 14'd0;
      first_frame_reg[0] <= 8'd0;
      first_frame_reg[1] <= 8'd0;
      last_frame_reg[0]  <= 8'd0;
      last_frame_reg[1]  <= 8'd0;
    end else begin
      if (frame_start && !started_reg) begin
        started_reg <= 1'b1;
        fill_bank_reg <= 1'b0;
        frames_reg <= 8'd1;
        period_frames_reg <= period_frames;
        first_frame_reg[0] <= frame_number;
        last_frame_reg[0] <= frame_number;
      end else if (period_end) begin
        fill_bank_reg <= closed_bank;
        frames_reg <= 8'd1;
        period_frames_reg <= period_frames;
        first_frame_reg[closed_bank] <= frame_number;
        last_frame_reg[closed_bank] <= frame_number;
        closed_reg[open_bank] <= 1'b1;
        closed_reg[closed_bank] <= 1'b0;
        pending_reg[open_bank] <= 1'b1;
        delay_reg[open_bank] <= DRAIN_DELAY;
      end else if (frame_start) begin
        frames_reg <= frames_reg + 8'd1;
        last_frame_reg[open_bank] <= frame_number;
      end
      if (delay_reg[0] != 14'd0) delay_reg[0] <= delay_reg[0] - 14'd1;
      if (delay_reg[1] != 14'd0) delay_reg[1] <= delay_reg[1] - 14'd1;
      if (drain_start) closed_reg[start_bank] <= 1'b0;
      if (drain_finish) pending_reg[drain_bank_reg] <= 1'b0;
    end
  end

  // Bank of the head beat
  wire [ 7:0] open_age = head_frame - first_frame_reg[open_bank];
  wire [ 7:0] open_span = last_frame_reg[open_bank] - first_frame_reg[open_bank];
  wire [ 7:0] closed_age = head_frame - first_frame_reg[closed_bank];
  wire [ 7:0] closed_span = last_frame_reg[closed_bank] - first_frame_reg[closed_bank];
  wire        in_open = started_reg && (open_age <= open_span);
  wire        in_closed = closed_reg[closed_bank] && (closed_age <= closed_span);
  wire        target_bank = in_open ? open_bank : closed_bank;
  wire        head_late = !in_open && !in_closed;
  wire        head_blocked = in_open && pending_reg[open_bank];

  // Reset sweep of both banks
  reg         sweep_reg;
  reg  [11:0] sweep_address_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg         <= 1'b1;
      sweep_address_reg <= 12'd0;
    end else if (sweep_reg) begin
      sweep_address_reg <= sweep_address_reg + 12'd1;
      if (sweep_address_reg == 12'hfff) sweep_reg <= 1'b0;
    end
  end

  // Read-modify-write of one entry
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_READ = 2'd1;
  localparam [1:0] STATE_WRITE = 2'd2;

  reg [1:0] state_reg;
  reg work_bank_reg;
  reg [11:0] work_terminal_reg;
  reg [2:0] work_cause_reg;
  reg [15:0] work_fraction_reg;
  reg [15:0] work_frequency_reg;
  reg [ENTRY_W-1:0] work_entry_reg;
  reg work_new_reg;
  reg [12:0] list_count_reg[0:1];

  wire [ENTRY_W-1:0] entry_read_data[0:1];
  wire [ENTRY_W-1:0] old_entry = entry_read_data[work_bank_reg];
  wire [15:0] old_first = old_entry[15:0];
  wire [23:0] old_differences = old_entry[39:16];
  wire [23:0] old_frequencies = old_entry[63:40];
  wire [7:0] old_count = old_entry[71:64];
  wire [7:0] old_missed = old_entry[79:72];
  wire [15:0] wrapped = work_fraction_reg - old_first;

  wire drain_record_valid;
  wire [127:0] drain_record;
  wire record_full;

  wire engine_ready = !sweep_reg && state_reg == STATE_IDLE && !meas_empty;
  wire head_acquisition = (head_type == BMCD_TYPE_ACQ);
  wire take_acquisition = engine_ready && head_acquisition && !drain_record_valid;
  wire take_late = engine_ready && !head_acquisition && head_late;
  wire take_sync = engine_ready && !head_acquisition && !head_late && !head_blocked;

  assign meas_pop = take_acquisition || take_late || take_sync;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      list_count_reg[0] <= 13'd0;
      list_count_reg[1] <= 13'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: if (take_sync) state_reg <= STATE_READ;
        STATE_READ: state_reg <= STATE_WRITE;
        default: begin
          state_reg <= STATE_IDLE;
          if (work_new_reg) list_count_reg[work_bank_reg] <= list_count_reg[work_bank_reg] + 13'd1;
        end
      endcase
      if (drain_finish) list_count_reg[drain_bank_reg] <= 13'd0;
    end
  end

  always @(posedge clk) begin
    if (take_sync) begin
      work_bank_reg      <= target_bank;
      work_terminal_reg  <= head_terminal;
      work_cause_reg     <= head_cause;
      work_fraction_reg  <= head_fraction;
      work_frequency_reg <= head_frequency;
    end
  end

  // New entry from the old one
  always @(posedge clk) begin
    if (state_reg == STATE_READ) begin
      work_new_reg   <= (old_count == 8'd0) && (old_missed == 8'd0);
      work_entry_reg <= old_entry;
      if (work_cause_reg != BMCD_CAUSE_NONE) begin
        work_entry_reg[79:72] <= (old_missed == 8'hff) ? old_missed : old_missed + 8'd1;
        work_entry_reg[82:80] <= work_cause_reg;
      end else if (old_count == 8'd0) begin
        work_entry_reg[15:0]  <= work_fraction_reg;
        work_entry_reg[39:16] <= 24'd0;
        work_entry_reg[63:40] <= {{8{work_frequency_reg[15]}}, work_frequency_reg};
        work_entry_reg[71:64] <= 8'd1;
      end else if (old_count != 8'hff) begin
        work_entry_reg[39:16] <= old_differences + {{8{wrapped[15]}}, wrapped};
        work_entry_reg[63:40] <= old_frequencies + {{8{work_frequency_reg[15]}}, work_frequency_reg};
        work_entry_reg[71:64] <= old_count + 8'd1;
      end
    end
  end

  // Drain list reads every second cycle
  reg drain_phase_reg;
  reg [12:0] drain_index_reg;
  reg [12:0] drain_count_reg;
  reg [7:0] drain_frame_reg;
  reg list_valid_reg;
  reg entry_valid_reg;
  reg [11:0] entry_terminal_reg;

  wire drain_ready_0 = pending_reg[0] && delay_reg[0] == 14'd0;
  wire drain_ready_1 = pending_reg[1] && delay_reg[1] == 14'd0;
  wire engine_on_0 = (state_reg != STATE_IDLE) && !work_bank_reg;
  wire engine_on_1 = (state_reg != STATE_IDLE) && work_bank_reg;
  wire start_0 = drain_ready_0 && !engine_on_0 && !(take_sync && !target_bank);
  wire start_1 = drain_ready_1 && !engine_on_1 && !(take_sync && target_bank);
  wire list_issue = drain_active_reg && !drain_phase_reg && (drain_index_reg < drain_count_reg);
  wire [11:0] list_read_data[0:1];

  assign start_bank = !start_0;
  assign drain_start = !drain_active_reg && (start_0 || start_1);
  assign drain_finish = drain_active_reg && (drain_index_reg >= drain_count_reg) && !list_valid_reg &&
                        !entry_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_active_reg <= 1'b0;
      drain_bank_reg   <= 1'b0;
      drain_phase_reg  <= 1'b0;
      drain_index_reg  <= 13'd0;
      drain_count_reg  <= 13'd0;
      list_valid_reg   <= 1'b0;
      entry_valid_reg  <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_active_reg <= 1'b1;
        drain_bank_reg   <= start_bank;
        drain_phase_reg  <= 1'b0;
        drain_index_reg  <= 13'd0;
        drain_count_reg  <= list_count_reg[start_bank];
      end else if (drain_finish) begin
        drain_active_reg <= 1'b0;
      end else if (drain_active_reg) begin
        drain_phase_reg <= ~drain_phase_reg;
        if (list_issue) drain_index_reg <= drain_index_reg + 13'd1;
      end
      list_valid_reg  <= list_issue;
      entry_valid_reg <= list_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (drain_start) drain_frame_reg <= first_frame_reg[start_bank];
    if (list_valid_reg) entry_terminal_reg <= list_read_data[drain_bank_reg];
  end

  // Bank ports
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire drain_here = drain_active_reg && drain_bank_reg == bank;
      wire engine_read = take_sync && target_bank == bank;
      wire engine_write = state_reg == STATE_WRITE && work_bank_reg == bank;
      wire        entry_enable = sweep_reg || (drain_here && (list_valid_reg || entry_valid_reg)) ||
                                 engine_read || engine_write;
      wire entry_write = sweep_reg || (drain_here && entry_valid_reg) || engine_write;
      wire [11:0] entry_address = sweep_reg ? sweep_address_reg :
                                  drain_here && list_valid_reg ? list_read_data[bank] :
                                  drain_here && entry_valid_reg ? entry_terminal_reg :
                                  engine_read ? head_terminal : work_terminal_reg;
      wire [ENTRY_W-1:0] entry_write_data = (sweep_reg || drain_here) ? {ENTRY_W{1'b0}} : work_entry_reg;
      wire list_append = engine_write && work_new_reg;
      wire list_enable = (drain_here && list_issue) || list_append;
      wire [11:0] list_address = list_append ? list_count_reg[bank][11:0] : drain_index_reg[11:0];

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
          .WIDTH     (12),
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
  bmcd_rpt_drain #(
      .ENTRY_W(ENTRY_W)
  ) averaging (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (entry_valid_reg),
      .s_terminal(entry_terminal_reg),
      .s_frame   (drain_frame_reg),
      .s_entry   (entry_read_data[drain_bank_reg]),
      .m_valid   (drain_record_valid),
      .m_record  (drain_record)
  );

  // Record queue, the drain goes first
  wire [127:0] acquisition_record = {
    43'd0,
    head_offset,
    head_frequency,
    head_fraction,
    3'd0,
    head_time_slot,
    2'd0,
    head_slot,
    6'd0,
    head_outside,
    head_cause,
    head_frame,
    head_terminal,
    KIND_ACQUISITION
  };
  wire record_push = drain_record_valid || take_acquisition;
  wire [127:0] record_data = drain_record_valid ? drain_record : acquisition_record;
  wire [127:0] record_head;
  wire record_empty;
  wire [4:0] record_count;
  reg beat_reg;
  wire record_pop = m_report_tvalid && m_report_tready && beat_reg;
  wire dropped = record_push && record_full;

  bmcd_fifo #(
      .WIDTH(128),
      .DEPTH(RECORD_DEPTH)
  ) record_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(record_data),
      .pop      (record_pop),
      .head     (record_head),
      .empty    (record_empty),
      .full     (record_full),
      .count    (record_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg        <= 1'b0;
      stat_drop_event <= 1'b0;
    end else begin
      if (m_report_tvalid && m_report_tready) beat_reg <= ~beat_reg;
      stat_drop_event <= dropped;
    end
  end

  assign m_report_tvalid = !record_empty;
  assign m_report_tdata  = beat_reg ? record_head[127:64] : record_head[63:0];
  assign m_report_tlast  = beat_reg;

  // Queue levels are watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{meas_count, record_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // Counters
  bmcd_counter dropped_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_dropped),
      .increment({1'b0, dropped}),
      .count    (stat_dropped)
  );

  bmcd_counter late_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_late),
      .increment({1'b0, take_late}),
      .count    (stat_late)
  );

  bmcd_counter lost_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_lost),
      .increment({1'b0, s_meas_valid && meas_full}),
      .count    (stat_lost)
  );

endmodule
