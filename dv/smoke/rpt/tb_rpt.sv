// Report smoke bench

`timescale 1ns / 1ps

module tb_rpt;

  import bmcd_mon_pkg::*;

  `include "bmcd_defs.vh"

  localparam int DRAIN_DELAY = 8192;
  localparam int FIRST_FRAME = 250;
  localparam int TERMINALS = 24;
  localparam int WATCHDOG = 2_000_000;
  localparam int DRAIN_MARGIN = 200;

  int frame_cycles = 6000;
  int period_frames = 3;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  logic        meas_valid = 0;
  logic [ 1:0] meas_type;
  logic [ 2:0] meas_cause;
  logic        meas_outside;
  logic [11:0] meas_terminal;
  logic [ 7:0] meas_frame;
  logic [ 5:0] meas_slot;
  logic [ 4:0] meas_time_slot;
  logic [ 4:0] meas_offset;
  logic [15:0] meas_fraction;
  logic [15:0] meas_frequency;
  logic        frame_start = 0;
  logic [ 7:0] frame_number = 0;
  logic        tready = 1;
  wire         tvalid;
  wire  [63:0] tdata;
  wire         tlast;
  wire  [31:0] stat_dropped;
  wire  [31:0] stat_late;
  wire  [31:0] stat_lost;
  wire         stat_drop_event;

  bmcd_rpt dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_meas_valid      (meas_valid),
      .s_meas_type       (meas_type),
      .s_meas_cause      (meas_cause),
      .s_meas_outside    (meas_outside),
      .s_meas_terminal   (meas_terminal),
      .s_meas_frame      (meas_frame),
      .s_meas_slot       (meas_slot),
      .s_meas_time_slot  (meas_time_slot),
      .s_meas_offset     (meas_offset),
      .s_meas_fraction   (meas_fraction),
      .s_meas_frequency  (meas_frequency),
      .frame_start       (frame_start),
      .frame_number      (frame_number),
      .cfg_period_frames (8'(period_frames)),
      .m_report_tvalid   (tvalid),
      .m_report_tready   (tready),
      .m_report_tdata    (tdata),
      .m_report_tlast    (tlast),
      .stat_clear_dropped(1'b0),
      .stat_clear_late   (1'b0),
      .stat_clear_lost   (1'b0),
      .stat_dropped      (stat_dropped),
      .stat_late         (stat_late),
      .stat_lost         (stat_lost),
      .stat_drop_event   (stat_drop_event)
  );

  // Accumulator of one terminal in one period, as the monitor description states it
  typedef struct {
    int first;
    longint differences;
    longint frequencies;
    int count;
    int missed;
    int cause;
  } entry_t;

  entry_t periods[int][int];
  int order[int][$];
  logic [127:0] expected_reports[$];
  logic [127:0] expected_acquisitions[$];
  int terminal_list[TERMINALS];
  int terminal_timing[TERMINALS];
  int frame_index = -1;
  int expected_late = 0;
  int received_reports = 0;
  int received_acquisitions = 0;
  int drop_events = 0;
  int failures = 0;
  int spread = 800;
  bit strict = 1;
  int worst_error = 0;
  int expected_pushed = 0;

  function automatic int wrap16(longint value);
    longint low = value & 65535;
    return int'(low >= 32768 ? low - 65536 : low);
  endfunction

  function automatic void accumulate(int period, int terminal, int cause, int fraction,
                                     int frequency);
    entry_t entry;
    if (!periods[period].exists(terminal)) begin
      entry = '{0, 0, 0, 0, 0, 0};
      order[period].push_back(terminal);
    end else begin
      entry = periods[period][terminal];
    end
    if (cause != 0) begin
      entry.missed = entry.missed == 255 ? 255 : entry.missed + 1;
      entry.cause  = cause;
    end else if (entry.count == 0) begin
      entry.first = fraction & 65535;
      entry.differences = 0;
      entry.frequencies = frequency;
      entry.count = 1;
    end else if (entry.count < 255) begin
      entry.differences += wrap16(fraction - entry.first);
      entry.frequencies += frequency;
      entry.count += 1;
    end
    periods[period][terminal] = entry;
  endfunction

  // Periods as the report description states them
  int frame_period[int];
  int period_first[int];
  int period_close_cycle[int];
  int period_drain_end[int];
  int acquisition_cycles[$];
  int open_period = 0;
  int open_frames = 0;
  bit period_opened = 0;
  int held_ends = 0;

  // Latest cycle in which the drain of a period can end, or -1 while it is not yet closed
  function automatic int latest_drain_end(int period);
    int ready;
    int start;
    int records = 0;
    if (period < 0) return 0;
    if (!period_close_cycle.exists(period)) return -1;
    if (period_drain_end.exists(period)) return period_drain_end[period];
    ready = period_close_cycle[period] + DRAIN_DELAY + 1;
    start = ready;
    if (period > 0 && latest_drain_end(period - 1) + 1 > start)
      start = latest_drain_end(period - 1) + 1;
    foreach (acquisition_cycles[index]) if (acquisition_cycles[index] >= ready - 100) records++;
    return start + DRAIN_MARGIN + 2 * order[period].size() + 2 * records;
  endfunction

  // Whether the drain of a period has ended before a frame start in this cycle
  function automatic bit drain_ended(int period, int cycle);
    int earliest;
    int latest;
    if (period < 0) return 1;
    earliest = period_close_cycle[period] + DRAIN_DELAY + 1 +
        (order[period].size() == 0 ? 1 : 2 * order[period].size() + 2);
    if (cycle <= earliest) return 0;
    latest = latest_drain_end(period);
    if (cycle > latest) begin
      period_drain_end[period] = latest;
      return 1;
    end
    $display("ERROR frame start at cycle %0d too near the end of the drain of period %0d", cycle,
             period);
    failures++;
    return 1;
  endfunction

  // A frame start ends the open period once it has run its frames and its bank is free
  function automatic void frame_started(int cycle);
    period_opened = 0;
    if (frame_index == 0) begin
      period_first[0] = 0;
      open_frames = 1;
    end else if (open_frames >= period_frames && drain_ended(open_period - 2, cycle)) begin
      period_close_cycle[open_period] = cycle;
      open_period++;
      period_first[open_period] = frame_index;
      open_frames = 1;
      period_opened = 1;
      $display("INFO period %0d opened at frame %0d", open_period, frame_index);
    end else begin
      if (open_frames >= period_frames) begin
        held_ends++;
        $display("INFO period %0d runs on into frame %0d, its bank is still busy", open_period,
                 frame_index);
      end
      open_frames++;
    end
    frame_period[frame_index] = open_period;
  endfunction

  // Close a period into its expected reports
  bit closed_periods[int];

  function automatic void close_period(int period);
    int first_frame = (FIRST_FRAME + period_first[period]) % 256;
    closed_periods[period] = 1;
    foreach (order[period][index]) begin
      int terminal = order[period][index];
      entry_t entry = periods[period][terminal];
      longint reciprocal = entry.count == 0 ? 0 : (131072 + entry.count) / (2 * entry.count);
      longint mean = (entry.differences * reciprocal + 32768) >>> 16;
      longint frequency = (entry.frequencies * reciprocal + 32768) >>> 16;
      int fraction = int'((entry.first + mean) & 65535);
      if (frequency > 32767) frequency = 32767;
      if (frequency < -32768) frequency = -32768;
      expected_pushed++;
      expected_reports.push_back({
                                 48'd0,
                                 16'(frequency),
                                 16'(fraction),
                                 8'(entry.missed),
                                 8'(entry.count),
                                 6'd0,
                                 1'b0,
                                 3'(entry.cause),
                                 8'(first_frame),
                                 12'(terminal),
                                 2'd1
                                 });
    end
  endfunction

  task automatic send(int kind, int cause, int terminal, int frame, int fraction, int frequency);
    @(posedge clk);
    present(kind, cause, terminal, frame, fraction, frequency);
    @(posedge clk);
    meas_valid <= 0;
  endtask

  // Put one beat on the input for the coming cycle
  task automatic present(int kind, int cause, int terminal, int frame, int fraction, int frequency);
    meas_valid <= 1;
    meas_type <= kind[1:0];
    meas_cause <= cause[2:0];
    meas_outside <= 0;
    meas_terminal <= terminal[11:0];
    meas_frame <= frame[7:0];
    meas_slot <= 6'(terminal);
    meas_time_slot <= 5'(terminal);
    meas_offset <= kind == BMCD_TYPE_ACQ ? 5'(terminal % 17 - 8) : 5'd0;
    meas_fraction <= kind == BMCD_TYPE_ACQ || cause == 0 ? fraction[15:0] : 16'd0;
    meas_frequency <= kind == BMCD_TYPE_ACQ || cause == 0 ? frequency[15:0] : 16'd0;
  endtask

  // One synchronization or acquisition beat for a frame
  task automatic send_random(int frame);
    int pick = $urandom_range(0, TERMINALS - 1);
    int terminal = terminal_list[pick];
    int fraction = wrap16(terminal_timing[pick] + $signed($urandom_range(0, 2 * spread)) - spread);
    int frequency = $urandom_range(0, 2000) - 1000;
    int roll = $urandom_range(0, 9);
    int period = frame_period[frame];
    if (roll == 0) begin
      acquisition_cycles.push_back(cycles);
      expected_acquisitions.push_back({
                                      43'd0,
                                      5'(terminal % 17 - 8),
                                      16'(frequency),
                                      16'(fraction),
                                      3'd0,
                                      5'(terminal),
                                      2'd0,
                                      6'(terminal),
                                      6'd0,
                                      1'b0,
                                      3'd0,
                                      8'((FIRST_FRAME + frame) % 256),
                                      12'(terminal),
                                      2'd2
                                      });
      send(BMCD_TYPE_ACQ, 0, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
    end else begin
      int cause = (roll == 1) ? BMCD_CAUSE_NO_SIGNAL : (roll == 2) ? BMCD_CAUSE_NO_MONITOR : 0;
      accumulate(period, terminal, cause, fraction, frequency);
      send(BMCD_TYPE_SYNC, cause, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
    end
  endtask

  // Frame strobes and traffic
  task automatic run_frame(int late_beats, bit very_late);
    frame_index++;
    @(posedge clk);
    frame_start  <= 1;
    frame_number <= 8'((FIRST_FRAME + frame_index) % 256);
    @(posedge clk);
    frame_start <= 0;
    frame_start_cycle.push_back(cycles);
    frame_started(cycles);
    for (int cycle = 0; cycle < frame_cycles - 200; cycle += 100) begin
      if (late_beats > 0 && frame_index > 0) begin
        send_random(frame_index - 1);
        late_beats--;
        if (late_beats == 0 && period_opened) close_period(open_period - 1);
      end else if (cycle < frame_cycles - 800) begin
        send_random(frame_index);
      end else begin
        repeat (2) @(posedge clk);
      end
      repeat (96) @(posedge clk);
      if (very_late && cycle == 4000 && frame_index >= period_frames) begin
        very_late = 0;
        expected_late++;
        send(BMCD_TYPE_SYNC, 0, terminal_list[0],
             (FIRST_FRAME + frame_index - period_frames - 1) % 256, 0, 0);
      end
    end
    while (cycles % frame_cycles != 0) @(posedge clk);
  endtask

  int cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;

  // Period of a report, from its first frame, against the frame starts
  int frame_start_cycle[$];
  int period_reports[int];
  bit period_terminals[int][int];
  int last_report_period = 0;

  function automatic void check_report_period(logic [127:0] report);
    int period = -1;
    int terminal = int'(report[13:2]);
    foreach (closed_periods[index]) begin
      if (period < 0 && index >= last_report_period &&
          (FIRST_FRAME + period_first[index]) % 256 == int'(report[21:14]))
        period = index;
    end
    if (period < 0) begin
      $display("ERROR report of terminal %0d names frame %0d, not the first frame of a period",
               terminal, report[21:14]);
      failures++;
      return;
    end
    if (cycles < period_close_cycle[period] + DRAIN_DELAY) begin
      $display("ERROR report of period %0d at cycle %0d, before its drain could start", period,
               cycles);
      failures++;
    end
    if (strict && period_close_cycle.exists(
            period + 1
        ) && cycles >= period_close_cycle[period+1] + DRAIN_DELAY) begin
      $display("ERROR report of period %0d at cycle %0d, after the next period's drain began",
               period, cycles);
      failures++;
    end
    if (period < last_report_period) begin
      $display("ERROR report of period %0d after a report of period %0d", period,
               last_report_period);
      failures++;
    end
    if (period_terminals[period].exists(terminal)) begin
      $display("ERROR terminal %0d reported twice for period %0d", terminal, period);
      failures++;
    end
    period_terminals[period][terminal] = 1;
    last_report_period = period;
    if (!period_reports.exists(period)) period_reports[period] = 0;
    period_reports[period]++;
  endfunction

  // Collect records
  logic [127:0] record;
  bit second_beat = 0;

  // Records on the port with their edges, for the tests run against the report model
  bmcd_rpt_model model;
  bmcd_report port_records[$];
  int first_edge;

  always @(posedge clk) begin
    if (rst_n && stat_drop_event) drop_events++;
    if (rst_n && tvalid && tready) begin
      if (!second_beat) begin
        record[63:0] = tdata;
        first_edge   = cycles;
        second_beat  = 1;
      end else begin
        record[127:64] = tdata;
        second_beat = 0;
        if (model != null) begin
          bmcd_report seen;
          seen = new();
          seen.beats = '{record[63:0], record[127:64]};
          seen.first_edge = first_edge;
          seen.arrival = cycles;
          seen.decode();
          port_records.push_back(seen);
        end else if (record[1:0] == 2'd2) begin
          logic [127:0] expected;
          expected = expected_acquisitions.pop_front();
          while (!strict && record !== expected && expected_acquisitions.size() > 0) begin
            expected = expected_acquisitions.pop_front();
          end
          received_acquisitions++;
          if (record !== expected) begin
            $display("ERROR acquisition record %h, expected %h", record, expected);
            failures++;
          end
        end else begin
          logic [127:0] expected;
          check_report_period(record);
          expected = expected_reports.pop_front();
          while (!strict && record !== expected && expected_reports.size() > 0) begin
            expected = expected_reports.pop_front();
          end
          received_reports++;
          foreach (terminal_list[index]) begin
            if (terminal_list[index] == record[13:2] && record[39:32] != 0) begin
              int error;
              error = wrap16(record[63:48] - terminal_timing[index]);
              if (error < 0) error = -error;
              if (error > worst_error) worst_error = error;
            end
          end
          if (record !== expected) begin
            $display("ERROR report %h, expected %h", record, expected);
            failures++;
          end
        end
      end
    end
  end

  // Acquisition record as the input beat of present() gives it
  function automatic logic [127:0] acquisition_record(int terminal, int frame, int fraction,
                                                      int frequency);
    return {
      43'd0,
      5'(terminal % 17 - 8),
      16'(frequency),
      16'(fraction),
      3'd0,
      5'(terminal),
      2'd0,
      6'(terminal),
      6'd0,
      1'b0,
      3'd0,
      8'(frame),
      12'(terminal),
      2'd2
    };
  endfunction

  task automatic strobe();
    while (cycles % frame_cycles != 0) @(posedge clk);
    strobe_now();
  endtask

  // Frame start in the coming cycle, early or on time
  task automatic strobe_now();
    frame_index++;
    @(posedge clk);
    frame_start  <= 1;
    frame_number <= 8'((FIRST_FRAME + frame_index) % 256);
    @(posedge clk);
    frame_start <= 0;
    frame_start_cycle.push_back(cycles);
    frame_started(cycles);
    if (model != null)
      model.add_frame_start(cycles, FIRST_FRAME + frame_index, 0, clamp_frames(period_frames));
  endtask

  // Queue levels seen while the worst case runs
  int input_level_max = 0;
  int record_level_max = 0;

  always @(posedge clk) begin
    if (rst_n && int'(dut.meas_count) > input_level_max) input_level_max = int'(dut.meas_count);
    if (rst_n && int'(dut.record_count) > record_level_max)
      record_level_max = int'(dut.record_count);
  end

  // One beat for the worst case, sync beats go to the period model
  task automatic worst_beat(int kind, int cause, int terminal, int period, int frame);
    int fraction = $urandom_range(0, 65535);
    int frequency = $urandom_range(0, 2000) - 1000;
    @(posedge clk);
    if (kind == BMCD_TYPE_ACQ) begin
      acquisition_cycles.push_back(cycles);
      expected_acquisitions.push_back(acquisition_record(
                                      terminal, (FIRST_FRAME + frame) % 256, fraction, frequency));
    end else begin
      accumulate(period, terminal, cause, cause == 0 ? fraction : 0, frequency);
    end
    present(kind, cause, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
  endtask

  task automatic pause(int count);
    repeat (count) begin
      @(posedge clk);
      meas_valid <= 0;
    end
  endtask

  // A long drain meets the beats of a re-lock that erased every slot, with tready high
  task automatic run_burst();
    int drainers;
    if (!$value$plusargs("drainers=%d", drainers)) drainers = 1000;
    tready <= 1;

    // Period 0 touches many terminals, so its drain is long
    strobe();
    for (int index = 0; index < drainers; index++) begin
      worst_beat(BMCD_TYPE_SYNC, 0, 2048 + index, 0, 0);
      pause(3);
    end
    strobe();
    strobe();
    strobe();
    close_period(0);
    strobe();

    // Beats of period 1 while the drain of period 0 runs
    while (cycles < frame_start_cycle[3] + DRAIN_DELAY + 200) @(posedge clk);
    $display("INFO worst case starts at cycle %0d, %0d records received", cycles, received_reports);
    for (int index = 0; index < 8; index++)
      worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_RELOCK, 3200 + index, 1, 4);
    for (int index = 0; index < 64; index++) begin
      worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_RELOCK, 3300 + index, 1, 4);
      if (index % 4 == 0) worst_beat(BMCD_TYPE_ACQ, 0, 3400 + index, 1, 4);
      else pause(1);
      pause(2);
    end
    for (int index = 0; index < 8; index++)
      worst_beat(index % 2 ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC, 0, 3500 + index, 1, 4);
    pause(1);
    $display("INFO worst case sent at cycle %0d, drain of period 0 still running: %0d", cycles,
             dut.drain_active_reg);
    strobe();
    strobe();
    close_period(1);
    strobe();
    strobe();
    $display("MEASURE worst case input queue level at most %0d of 32", input_level_max);
    $display("MEASURE worst case record queue level at most %0d of 16", record_level_max);
  endtask

  task automatic wait_until(int cycle);
    while (cycles < cycle) @(posedge clk);
  endtask

  // Beats of one frame, 20 cycles apart
  task automatic frame_beats(int frame, int count);
    repeat (count) begin
      send_random(frame);
      repeat (18) @(posedge clk);
    end
  endtask

  // Frame starts that come while a bank still holds an undrained period, one in mid-drain
  task automatic run_early();
    int start;
    int drainers;
    if (!$value$plusargs("drainers=%d", drainers)) drainers = 600;
    tready <= 1;

    // Period 0 touches many terminals, so its drain is long
    strobe_now();
    start = frame_start_cycle[0];
    for (int index = 0; index < drainers; index++) begin
      worst_beat(BMCD_TYPE_SYNC, index % 7 == 0 ? BMCD_CAUSE_NO_SIGNAL : 0, 2048 + index, 0, 0);
      pause(3);
    end

    // Period 1 in bank 1
    wait_until(start + 6080);
    strobe_now();
    close_period(0);
    frame_beats(1, 10);

    // Period 2 opens in bank 0 before the drain of period 0, so its beats wait
    wait_until(start + 12160);
    strobe_now();
    frame_beats(1, 4);
    close_period(1);
    frame_beats(2, 12);

    // Early frame start in mid-drain, period 2 runs on
    wait_until(start + 6080 + DRAIN_DELAY + drainers);
    $display("INFO early frame start at cycle %0d, drain running: %0d, input queue %0d", cycles,
             dut.drain_active_reg, dut.meas_count);
    strobe_now();
    frame_beats(3, 8);

    // After the drain period 2 ends, and period 3 waits for the drain of period 1
    wait_until(start + 17500);
    strobe_now();
    frame_beats(3, 4);
    close_period(2);
    frame_beats(4, 6);

    // Early frame start before that drain, period 3 runs on
    wait_until(start + 19500);
    strobe_now();
    frame_beats(5, 6);

    // Frame starts on time from here
    wait_until(start + 23000);
    strobe_now();
    frame_beats(5, 4);
    close_period(3);
    frame_beats(6, 10);
    wait_until(start + 29080);
    strobe_now();
    frame_beats(6, 4);
    close_period(4);
    frame_beats(7, 10);
    wait_until(start + 35160);
    strobe_now();
    frame_beats(7, 4);
    close_period(5);
    frame_beats(8, 6);
    wait_until(start + 35160 + DRAIN_DELAY + 1000);
    $display("MEASURE period ends held %0d, input queue level at most %0d of 32", held_ends,
             input_level_max);
    if (held_ends != 2) begin
      $display("ERROR %0d period ends held, the run was meant to hold 2", held_ends);
      failures++;
    end
  endtask

  function automatic int clamp_frames(int value);
    return bmcd_rpt_model::clamp_frames(value);
  endfunction

  // Cycle of the last beat shown to the report model
  int last_beat_cycle;

  // One beat for the coming cycle, shown to the report model in that cycle
  task automatic model_beat(int kind, int cause, int terminal, int frame);
    model_present(kind, cause, terminal, frame);
    @(posedge clk);
    meas_valid <= 0;
  endtask

  // Put a beat on the input for the coming cycle and show it to the report model
  task automatic model_present(int kind, int cause, int terminal, int frame);
    bmcd_mon_meas meas = new();
    int fraction = $urandom_range(0, 65535);
    int frequency = $urandom_range(0, 2000) - 1000;
    @(posedge clk);
    present(kind, cause, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
    meas.kind = kind;
    meas.cause = cause;
    meas.terminal = terminal;
    meas.frame = (FIRST_FRAME + frame) % 256;
    meas.slot = terminal % 64;
    meas.time_slot = terminal % 32;
    meas.offset = kind == BMCD_TYPE_ACQ ? terminal % 17 - 8 : 0;
    meas.fraction = kind == BMCD_TYPE_ACQ || cause == 0 ? fraction : 0;
    meas.frequency = kind == BMCD_TYPE_ACQ || cause == 0 ? frequency : 0;
    if (meas.fraction >= 32768) meas.fraction -= 65536;
    model.add_beat(meas, 0, cycles + 1);
    last_beat_cycle = cycles + 1;
  endtask

  // Beats of a frame, a given number of cycles apart, one in ten an acquisition beat
  task automatic model_beats(int frame, int count, int spacing);
    repeat (count) begin
      int roll = $urandom_range(0, 9);
      int cause = (roll == 1) ? BMCD_CAUSE_NO_SIGNAL : (roll == 2) ? BMCD_CAUSE_RELOCK : 0;
      int terminal = 64 * $urandom_range(0, 63) + frame;
      model_beat(roll == 0 ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC, cause, terminal, frame);
      repeat (spacing - 2) @(posedge clk);
    end
  endtask

  // Cycles in which stat_lost has grown by one, as the model lists them
  longint lost_seen_cycles[$];
  logic [31:0] lost_seen = 0;

  always @(posedge clk) begin
    if (rst_n && stat_lost != lost_seen) begin
      if (stat_lost != lost_seen + 1) begin
        $display("ERROR stat_lost went from %0d to %0d in cycle %0d", lost_seen, stat_lost, cycles);
        failures++;
      end
      lost_seen_cycles.push_back(cycles);
      lost_seen = stat_lost;
    end
  end

  // A period of one frame opens in a bank whose drain is still pending, and its beats fill the
  // input queue while they wait
  task automatic run_queue_full();
    int start;
    int drainers;
    int flood;
    int flood_end;
    int drain_earliest;
    int first_lost_cycle;
    int stated_lost;
    int exact;
    int timing;
    int take_beats;
    int take_cycle;
    int take_lost;
    int take_stated;
    bmcd_report want[$];
    if (!$value$plusargs("drainers=%d", drainers)) drainers = 1000;
    if (!$value$plusargs("flood=%d", flood)) flood = 44;
    if (!$value$plusargs("take_beats=%d", take_beats)) take_beats = 0;
    model = new();
    tready <= 1;

    // Period 0 touches many terminals, so its drain is long
    strobe_now();
    start = frame_start_cycle[0];
    for (int index = 0; index < drainers; index++) begin
      model_beat(BMCD_TYPE_SYNC, index % 7 == 0 ? BMCD_CAUSE_NO_SIGNAL : 0, 2048 + index, 0);
      pause(2);
    end

    // Period 1 in bank 1
    wait_until(start + frame_cycles);
    strobe_now();
    model_beats(1, 10, 20);

    // Period 2 opens in bank 0 before the drain of period 0 has started, so its first beat waits
    // at the head. A sync beat of period 1 and two acquisition beats are among the flood.
    wait_until(start + 2 * frame_cycles);
    strobe_now();
    wait_until(start + 2 * frame_cycles + 100);
    $display("INFO flood of %0d beats from cycle %0d", flood, cycles);
    for (int index = 0; index < flood; index++) begin
      if (index == 20 || index == 40) model_beat(BMCD_TYPE_ACQ, 0, 3000 + index, 2);
      else if (index == 36) model_beat(BMCD_TYPE_SYNC, 0, 3000 + index, 1);
      else model_beat(BMCD_TYPE_SYNC, index % 5 == 3 ? BMCD_CAUSE_RELOCK : 0, 3000 + index, 2);
      if (index == 32) first_lost_cycle = last_beat_cycle;
      repeat (8) @(posedge clk);
    end
    flood_end = cycles;

    // The drain of period 0 cannot end before it has read every terminal, two cycles each, so
    // the first 32 beats are held and every later one is lost
    drain_earliest = frame_start_cycle[1] + DRAIN_DELAY + 2 * drainers;
    if (flood_end >= drain_earliest) $fatal(1, "bench: flood ends after the drain could end");
    stated_lost = flood - 32;
    $display("INFO flood sent by cycle %0d, input queue %0d, drain of period 0 ends after %0d",
             flood_end, dut.meas_count, drain_earliest);

    // Beats back to back from the cycle in which the first beat is taken from the full queue,
    // which is the cycle after the drain of period 0 ends. Sync heads are taken every third
    // cycle, so the queue is full again at the start of every cycle but the one after a take,
    // and only the beats in those cycles are kept.
    take_cycle  = -1;
    take_stated = 0;
    if (take_beats > 0) begin
      while (model.periods.size() == 0 || model.periods[0].drain_end < 0) begin
        @(posedge clk);
        model.run(cycles - 1);
      end
      take_cycle = int'(model.periods[0].drain_end) + 1;
      if (cycles > take_cycle - 2) $fatal(1, "bench: drain end of period 0 known too late");
      wait_until(take_cycle - 2);
      for (int index = 0; index < take_beats; index++) begin
        model_present(BMCD_TYPE_SYNC, 0, 3100 + index, 2);
        if (index == 0 && last_beat_cycle != take_cycle)
          $fatal(
              1, "bench: beat in cycle %0d, not in the take cycle %0d", last_beat_cycle, take_cycle
          );
        if (index % 3 != 1) take_stated++;
      end
      @(posedge clk);
      meas_valid <= 0;
      $display("INFO %0d beats from cycle %0d, the first take from the full queue", take_beats,
               take_cycle);
    end

    // Beats after the drain are taken again
    wait_until(drain_earliest + 1000);
    $display("INFO input queue %0d at cycle %0d", dut.meas_count, cycles);
    model_beats(2, 12, 20);

    // Periods on time from here
    wait_until(start + 3 * frame_cycles);
    strobe_now();
    wait_until(start + 3 * frame_cycles + 3000);
    model_beats(3, 12, 20);
    wait_until(start + 4 * frame_cycles);
    strobe_now();
    model_beats(4, 12, 20);
    wait_until(start + 5 * frame_cycles);
    strobe_now();
    wait_until(start + 5 * frame_cycles + DRAIN_DELAY + 2000);

    // Every record against the report model, with its edges
    model.run(cycles);
    take_lost = 0;
    foreach (model.lost_cycles[index])
      if (take_cycle >= 0 && model.lost_cycles[index] > take_cycle &&
        model.lost_cycles[index] <= take_cycle + take_beats)
        take_lost++;
    if (take_beats > 0) begin
      bit head_taken = 0;
      bit first_lost = 0;
      foreach (model.take_cycles[index]) if (model.take_cycles[index] == take_cycle) head_taken = 1;
      foreach (model.lost_cycles[index])
      if (model.lost_cycles[index] == take_cycle + 1) first_lost = 1;
      $display("MEASURE input queue full: head taken in cycle %0d %0d, beat lost there %0d",
               take_cycle, head_taken, first_lost);
      $display("MEASURE input queue full: %0d of %0d beats from the take lost, stated %0d",
               take_lost, take_beats, take_stated);
      if (!head_taken) $fatal(1, "bench: the model takes no beat in cycle %0d", take_cycle);
      if (!first_lost || take_lost != take_stated) begin
        $display("ERROR model loses %0d of the beats from the take, the first %0d, stated %0d",
                 take_lost, first_lost, take_stated);
        failures++;
      end
      stated_lost += take_stated;
    end
    foreach (model.records[index])
      if (!model.records[index].dropped) want.push_back(model.records[index]);
    exact  = 0;
    timing = 0;
    foreach (port_records[index]) begin
      if (index >= want.size()) begin
        $display("ERROR record %s beyond the %0d of the model", port_records[index].show(),
                 want.size());
        failures++;
        continue;
      end
      if (port_records[index].beats != want[index].beats) begin
        $display("ERROR record %0d\n  seen %s\n  want %s", index, port_records[index].show(),
                 want[index].show());
        failures++;
      end else if (port_records[index].first_edge == want[index].first_edge &&
                   port_records[index].arrival == want[index].arrival) begin
        exact++;
      end
      if (port_records[index].first_edge != want[index].first_edge ||
          port_records[index].arrival != want[index].arrival) begin
        if (timing < 10)
          $display(
              "ERROR record %0d at edges %0d and %0d, model %0d and %0d",
              index,
              port_records[index].first_edge,
              port_records[index].arrival,
              want[index].first_edge,
              want[index].arrival
          );
        timing++;
        failures++;
      end
    end
    if (port_records.size() != want.size()) begin
      $display("ERROR %0d records, model %0d", port_records.size(), want.size());
      failures++;
    end
    $display("MEASURE input queue full: %0d of %0d records bit exact at the model's edges", exact,
             want.size());
    $display("MEASURE input queue full: lost %0d, stated %0d, model %0d, queue at most %0d of 32",
             stat_lost, stated_lost, model.lost, input_level_max);
    $display("MEASURE input queue full: first lost beat in cycle %0d, stat_lost from cycle %0d",
             first_lost_cycle, lost_seen_cycles.size() > 0 ? lost_seen_cycles[0] : -1);
    if (lost_seen_cycles != model.lost_cycles) begin
      $display("ERROR stat_lost grew in %0d cycles, the model loses %0d beats",
               lost_seen_cycles.size(), model.lost_cycles.size());
      foreach (lost_seen_cycles[index])
      if (index < model.lost_cycles.size() && lost_seen_cycles[index] != model.lost_cycles[index]) begin
        $display("ERROR stat_lost count %0d in cycle %0d, model %0d", index + 1,
                 lost_seen_cycles[index], model.lost_cycles[index]);
        break;
      end
      failures++;
    end
    $display("MEASURE input queue full: late %0d, model %0d, dropped %0d, model %0d", stat_late,
             model.late_cycles.size(), stat_dropped, model.drop_cycles.size());
    if (stat_lost != stated_lost || model.lost != stated_lost) begin
      $display("ERROR %0d beats lost, model %0d, stated %0d", stat_lost, model.lost, stated_lost);
      failures++;
    end
    if (stat_late != model.late_cycles.size() || stat_dropped != model.drop_cycles.size()) begin
      $display("ERROR late or dropped counts differ from the model");
      failures++;
    end
    if (input_level_max != 32) begin
      $display("ERROR input queue reached %0d, not 32", input_level_max);
      failures++;
    end
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    string test;
    int count;
    int seed;
    int expected_total;
    if (!$value$plusargs("test=%s", test)) test = "periods";
    if (!$value$plusargs("periods=%d", count)) count = 4;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("spread=%d", spread)) spread = 800;
    void'($value$plusargs("period_frames=%d", period_frames));
    void'($value$plusargs("frame_cycles=%d", frame_cycles));
    void'($urandom(seed));
    foreach (terminal_list[index]) begin
      terminal_list[index]   = 64 * index + $urandom_range(0, 63);
      terminal_timing[index] = (index < 6) ? 32767 - index * 50 : $urandom_range(0, 65535);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    $display("INFO test %s, %0d periods of %0d frames of %0d cycles", test, count, period_frames,
             frame_cycles);

    // No burst can finish within the reset sweep
    repeat (4200) @(posedge clk);
    if (test == "stall") strict = 0;
    fork
      forever begin
        @(posedge clk);
        if (test == "stall") tready <= (frame_index % period_frames == 1) ? 1'b0 : 1'b1;
        else if (test == "burst" || test == "early_strobe" || test == "input_queue_full")
          tready <= 1'b1;
        else tready <= ($urandom_range(0, 9) < 7);
      end
    join_none
    if (test == "burst") begin
      run_burst();
    end else if (test == "early_strobe") begin
      run_early();
    end else if (test == "input_queue_full") begin
      run_queue_full();
    end else begin
      for (int period = 0; period < count; period++) begin
        for (int frame = 0; frame < period_frames; frame++) begin
          run_frame(frame == 0 ? 8 : 0, frame == period_frames - 1);
        end
        $display("INFO period %0d sent, %0d reports and %0d acquisition records received", period,
                 received_reports, received_acquisitions);
      end
      for (int frame = 0; frame < period_frames + 2; frame++) run_frame(8, 0);
    end
    tready <= 1;
    repeat (20000) @(posedge clk);
    expected_total = expected_pushed;

    // One report per terminal of every closed period
    begin
      string counts = "";
      int seen;
      foreach (closed_periods[period]) begin
        seen   = period_reports.exists(period) ? period_reports[period] : 0;
        counts = {counts, $sformatf(" %0d", seen)};
        if (strict && seen != order[period].size()) begin
          $display("ERROR period %0d gave %0d reports, expected %0d", period, seen,
                   order[period].size());
          failures++;
        end
      end
      $display("MEASURE reports per period%s", counts);
    end
    $display("MEASURE reports %0d of %0d expected, dropped %0d", received_reports, expected_total,
             stat_dropped);
    $display("MEASURE worst report error %0.4f symbol around terminals spread by %0.4f symbol",
             worst_error / 65536.0, spread / 65536.0);
    if (strict && worst_error > spread) begin
      $display("ERROR average outside the spread of its readings");
      failures++;
    end
    $display("MEASURE acquisition records %0d, late beats %0d, lost beats %0d",
             received_acquisitions, stat_late, stat_lost);
    if (stat_late != expected_late) begin
      $display("ERROR %0d late beats counted, %0d sent", stat_late, expected_late);
      failures++;
    end
    if (stat_lost != 0 || drop_events != stat_dropped) failures++;
    if (strict && (stat_dropped != 0 || received_reports != expected_total)) begin
      $display("ERROR reports missing");
      failures++;
    end
    if (!strict && (stat_dropped == 0 || received_reports + received_acquisitions + stat_dropped <
                    expected_total + received_acquisitions)) begin
      $display("ERROR stall test dropped nothing or lost records");
      failures++;
    end
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
