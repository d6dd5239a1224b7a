// Report smoke bench

`timescale 1ns / 1ps

module tb_rpt;

  `include "bmcd_defs.vh"

  localparam int DRAIN_DELAY = 8192;
  localparam int INPUT_DEPTH = 32;
  localparam int NEXT_DEPTH = 8;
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
  logic        plan_erasing = 0;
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
      .plan_erasing      (plan_erasing),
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

  // Erasure runs as first and last cycle of plan_erasing high
  int erase_first[$];
  int erase_last[$];

  // First cycle in which the bank of a closed period is ready for its drain
  function automatic int drain_ready(int period);
    int from = period_close_cycle[period];
    foreach (erase_last[index])
    if (erase_last[index] > from && erase_first[index] <= from + DRAIN_DELAY)
      from = erase_last[index];
    return from + DRAIN_DELAY + 1;
  endfunction

  // Latest cycle in which the drain of a period can end, or -1 while it is not yet closed
  function automatic int latest_drain_end(int period);
    int ready;
    int start;
    int records = 0;
    if (period < 0) return 0;
    if (!period_close_cycle.exists(period)) return -1;
    if (period_drain_end.exists(period)) return period_drain_end[period];
    ready = drain_ready(period);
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
    earliest = drain_ready(period) + (order[period].size() == 0 ? 1 : 2 * order[period].size() + 2);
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

  // A frame start ends the open period once it has run its frames and the other bank is drained
  function automatic void frame_started(int cycle);
    period_opened = 0;
    if (frame_index == 0) begin
      period_first[0] = 0;
      open_frames = 1;
    end else if (open_frames >= period_frames && drain_ended(open_period - 1, cycle)) begin
      period_close_cycle[open_period] = cycle;
      open_period++;
      period_first[open_period] = frame_index;
      open_frames = 1;
      period_opened = 1;
      $display("INFO period %0d opened at frame %0d", open_period, frame_index);
    end else begin
      if (open_frames >= period_frames) begin
        held_ends++;
        $display("INFO period %0d runs on into frame %0d, the other bank is not drained",
                 open_period, frame_index);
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

  // Whether a beat of this frame sent now is late, with a margin for the drain start
  function automatic bit surely_late(int frame);
    int period;
    if (!frame_period.exists(frame)) return 1;
    period = frame_period[frame];
    if (period < open_period - 1) return 1;
    return period == open_period - 1 && cycles > drain_ready(period) + 10;
  endfunction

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
      if (very_late && cycle == 4000 && frame_index >= period_frames && surely_late(
              frame_index - period_frames - 1
          )) begin
        very_late = 0;
        expected_late++;
        send(BMCD_TYPE_SYNC, 0, terminal_list[0],
             (FIRST_FRAME + frame_index - period_frames - 1) % 256, 0, 0);
      end
    end
    while (cycles % frame_cycles != 0) @(posedge clk);
  endtask

  int cycles = 0;
  int record_cycle = 0;
  always @(posedge clk) cycles <= cycles + 1;

  // Period of a report, from its first frame, against the frame starts
  int frame_start_cycle[$];
  int period_reports[int];
  int period_first_report[int];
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
    if (cycles < drain_ready(period)) begin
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
    if (!period_reports.exists(period)) begin
      period_reports[period] = 0;
      period_first_report[period] = record_cycle;
    end
    period_reports[period]++;
  endfunction

  // Collect records, each with the cycle of its first beat
  logic [127:0] record;
  bit second_beat = 0;

  always @(posedge clk) begin
    if (rst_n && stat_drop_event) drop_events++;
    if (rst_n && tvalid && tready) begin
      if (!second_beat) begin
        record[63:0] = tdata;
        record_cycle = cycles;
        second_beat  = 1;
      end else begin
        record[127:64] = tdata;
        second_beat = 0;
        if (record[1:0] == 2'd2) begin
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

  // Erasure run of plan, high from the cycle after first to the cycle after last
  task automatic erasure_run(int first, int last);
    erase_first.push_back(first);
    erase_last.push_back(last + 1);
    fork
      begin
        wait_until(first);
        plan_erasing <= 1;
        wait_until(last);
        plan_erasing <= 0;
      end
    join_none
  endtask

  // Misses of the coming frame wait at the head, then join the period of their frame
  task automatic run_coming();
    int start;
    int waiting;
    int moved;
    tready <= 1;

    // Period 0 of frames 0 and 1
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 6);

    // A miss of frame 1 is moved aside, and beats of frame 0 behind it go on
    wait_until(start + frame_cycles - 8000);
    @(posedge clk);
    present(BMCD_TYPE_SYNC, BMCD_CAUSE_PLAN_ERROR, 3000, (FIRST_FRAME + 1) % 256, 0, 0);
    for (int index = 0; index < 6; index++) begin
      pause(20);
      worst_beat(index == 3 ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC, 0, 3100 + index, 0, 0);
    end
    pause(1);
    wait_until(start + frame_cycles - 10);
    waiting = int'(dut.meas_count);
    moved   = int'(dut.next_count);
    $display(
        "MEASURE coming frame: before frame 1, %0d beats in the input queue, %0d moved, late %0d",
        waiting, moved, stat_late);
    if (waiting != 0 || moved != 1) begin
      $display("ERROR %0d beats wait and %0d are moved at the frame start, expected 0 and 1",
               waiting, moved);
      failures++;
    end

    // Frame 1 is one more frame of period 0, and the moved miss is placed first
    wait_until(start + frame_cycles);
    strobe_now();
    accumulate(0, 3000, BMCD_CAUSE_PLAN_ERROR, 0, 0);
    frame_beats(1, 4);

    // A miss of frame 2 waits until frame 2 opens period 1, a beat of frame 1 behind it
    wait_until(start + 2 * frame_cycles - 6000);
    worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_PLAN_ERROR, 3000, 1, 2);
    pause(30);
    worst_beat(BMCD_TYPE_SYNC, 0, 3200, 0, 1);
    pause(1);
    wait_until(start + 2 * frame_cycles);
    strobe_now();
    if (!period_opened) $fatal(1, "bench: frame 2 was meant to open period 1");
    close_period(0);
    frame_beats(2, 4);

    // Frame 3 is the second frame of period 1, and frame 4 closes it
    wait_until(start + 3 * frame_cycles);
    strobe_now();
    frame_beats(3, 4);
    wait_until(start + 4 * frame_cycles - 5000);
    worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_PLAN_ERROR, 3001, 2, 4);
    pause(1);
    wait_until(start + 4 * frame_cycles);
    strobe_now();
    close_period(1);
    frame_beats(4, 2);
    wait_until(start + 4 * frame_cycles + DRAIN_DELAY + 1000);
    $display("MEASURE coming frame: late %0d, lost %0d", stat_late, stat_lost);
  endtask

  // An early frame start while the other bank waits for its drain runs the open period on
  task automatic run_on();
    int start;
    int relock;
    tready <= 1;

    // Period 0 in bank 0, closed on time by frame 1
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 10);
    wait_until(start + frame_cycles);
    strobe_now();
    frame_beats(1, 6);

    // Early frame start 882 cycles into frame 1, before the drain of period 0
    wait_until(start + frame_cycles + 882);
    strobe_now();
    relock = frame_start_cycle[2];
    if (period_opened) $fatal(1, "bench: the early frame start was meant to run period 1 on");

    // Results of frame 0 come 3,100 cycles after it and still reach period 0
    wait_until(relock + 3100);
    for (int index = 0; index < 3; index++) begin
      worst_beat(BMCD_TYPE_SYNC, 0, 3000 + index, 0, 0);
      pause(40);
    end
    close_period(0);
    frame_beats(2, 6);

    // Frame 3 ends period 1 of frames 1 and 2
    wait_until(relock + frame_cycles);
    strobe_now();
    if (!period_opened) $fatal(1, "bench: frame 3 was meant to end period 1");
    frame_beats(2, 2);
    close_period(1);
    frame_beats(3, 4);
    wait_until(relock + 2 * frame_cycles);
    strobe_now();
    close_period(2);
    wait_until(relock + 2 * frame_cycles + DRAIN_DELAY + 1000);
    $display("MEASURE run on: period ends held %0d, late %0d", held_ends, stat_late);
    if (held_ends != 1) begin
      $display("ERROR %0d period ends held, the run was meant to hold 1", held_ends);
      failures++;
    end
  endtask

  // Erasure runs hold back the drain of the closed bank
  task automatic run_erasure();
    int start;
    int close;
    tready <= 1;

    // Period 0 of frame 0, closed by frame 1
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 8);
    wait_until(start + frame_cycles);
    strobe_now();
    close = frame_start_cycle[1];

    // A run of 14,500 cycles sends misses of frame 0 one in 200 cycles, among beats of frame 1
    erasure_run(close + 5, close + 14_505);
    for (int index = 0; index < 72; index++) begin
      wait_until(close + 100 + 200 * index);
      worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_RELOCK, 3000 + index, 0, 0);
      pause(1);
      if (index % 8 == 4) begin
        pause(50);
        send_random(1);
      end
    end
    close_period(0);
    $display("INFO last miss of the run in cycle %0d, %0d cycles after the frame start", cycles,
             cycles - close);

    // A short run 1,000 cycles into frame 2 delays the drain of period 1 by as much
    wait_until(start + 2 * frame_cycles);
    strobe_now();
    close = frame_start_cycle[2];
    erasure_run(close + 1000, close + 1100);
    frame_beats(2, 4);
    wait_until(close + DRAIN_DELAY + 600);
    worst_beat(BMCD_TYPE_SYNC, 0, 3100, 1, 1);
    pause(1);
    close_period(1);
    frame_beats(2, 4);
    wait_until(start + 3 * frame_cycles);
    strobe_now();
    close_period(2);
    wait_until(start + 3 * frame_cycles + DRAIN_DELAY + 1000);
    $display("MEASURE erasure: late %0d, lost %0d", stat_late, stat_lost);
  endtask

  // A miss of the coming frame issued early in a long last time slot is moved aside, so results
  // of the frame before behind it still reach the closed period before its drain
  task automatic run_wait_past_drain();
    int start;
    tready <= 1;

    // Period 0 of frame 0, closed by frame 1
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 6);
    wait_until(start + frame_cycles);
    strobe_now();

    // The miss of frame 2 comes at the issue point of frame 1, and results of frame 0 follow
    wait_until(start + frame_cycles + 400);
    worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_PLAN_ERROR, 3000, 2, 2);
    pause(1);
    wait_until(start + frame_cycles + 4000);
    for (int index = 0; index < 3; index++) begin
      worst_beat(BMCD_TYPE_SYNC, 0, 3100 + index, 0, 0);
      pause(40);
    end
    close_period(0);
    frame_beats(1, 4);
    wait_until(start + 2 * frame_cycles);
    strobe_now();
    close_period(1);
    wait_until(start + 3 * frame_cycles);
    strobe_now();
    close_period(2);
    wait_until(start + 3 * frame_cycles + DRAIN_DELAY + 1000);
    $display("MEASURE wait past drain: late %0d", stat_late);
  endtask

  // Frame start in a given cycle, then beats of the frame before and of the new frame
  task automatic frame_at(int cycle, int previous, int current);
    wait_until(cycle);
    strobe_now();
    frame_beats(frame_index - 1, previous);
    if (period_opened) close_period(open_period - 1);
    frame_beats(frame_index, current);
  endtask

  // Frame starts that come while the other bank waits for its drain, one in mid-drain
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

    // Period 1 opens on time, then runs on before and during the drain of period 0
    frame_at(start + 6080, 0, 10);
    frame_at(start + 12160, 4, 12);
    frame_at(start + 6080 + DRAIN_DELAY + drainers, 0, 8);
    $display("INFO frame start at cycle %0d, drain running: %0d", frame_start_cycle[3],
             dut.drain_active_reg);

    // Period 2 opens after that drain and runs on twice while period 1 waits
    frame_at(start + 17500, 4, 6);
    frame_at(start + 19500, 0, 6);
    frame_at(start + 23000, 4, 10);

    // Period 3 opens on time and runs on once
    frame_at(start + 29080, 4, 10);
    frame_at(start + 35160, 4, 6);
    wait_until(start + 35160 + DRAIN_DELAY + 1000);
    $display("MEASURE period ends held %0d, input queue level at most %0d of 32", held_ends,
             input_level_max);
    if (held_ends != 5) begin
      $display("ERROR %0d period ends held, the run was meant to hold 5", held_ends);
      failures++;
    end
  endtask

  // Cycles in which stat_lost has grown by one
  int lost_seen_cycles[$];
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

  // One beat of the flood, counted in its period only when the queue has room for it
  task automatic flood_beat(int kind, int terminal, int period, int frame, bit kept);
    int fraction = $urandom_range(0, 65535);
    int frequency = $urandom_range(0, 2000) - 1000;
    if (kept && kind == BMCD_TYPE_ACQ)
      expected_acquisitions.push_back(acquisition_record(
                                      terminal, (FIRST_FRAME + frame) % 256, fraction, frequency));
    else if (kept) accumulate(period, terminal, 0, fraction, frequency);
    present(kind, 0, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
  endtask

  // A miss of the coming frame waits at the head while the beats behind it fill the input queue
  task automatic run_queue_full();
    int start;
    int flood;
    int take_beats;
    int take_cycle;
    int stated_lost;
    int first_lost_cycle;
    if (!$value$plusargs("flood=%d", flood)) flood = 43;
    if (!$value$plusargs("take_beats=%d", take_beats)) take_beats = 0;
    tready <= 1;

    // Period 0 of frame 0
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 10);

    // Eight misses of frame 1 fill the next-frame queue and the ninth holds the head. 31 beats of
    // frame 0 fill the input queue behind it, and the rest are lost, an acquisition beat among
    // them.
    wait_until(start + frame_cycles - 1200);
    for (int index = 0; index < NEXT_DEPTH + 1; index++) begin
      worst_beat(BMCD_TYPE_SYNC, BMCD_CAUSE_PLAN_ERROR, 3000 + 64 * index, 1, 1);
      pause(10);
    end
    $display("INFO flood of %0d beats from cycle %0d", flood, cycles);
    for (int index = 0; index < flood; index++) begin
      @(posedge clk);
      flood_beat(index == 20 || index == 25 || index == 40 ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC,
                 3001 + index, 0, 0, index < INPUT_DEPTH - 1);
      if (index == INPUT_DEPTH - 1) first_lost_cycle = cycles + 1;
      pause(9);
    end
    stated_lost = flood - (INPUT_DEPTH - 1);
    $display("INFO flood sent by cycle %0d, input queue %0d", cycles, dut.meas_count);

    // Frame 1 ends period 0. The eight moved misses are placed from the cycle after, one in three
    // cycles, and the head is taken three cycles after the last. Beats back to back from that
    // cycle find the queue full in every cycle but the one after each take, because sync heads
    // are taken every third cycle.
    wait_until(start + frame_cycles);
    strobe_now();
    repeat (3 * NEXT_DEPTH) @(posedge clk);
    take_cycle = cycles + 1;
    for (int index = 0; index < take_beats; index++) begin
      flood_beat(BMCD_TYPE_SYNC, 3100 + index, 1, 1, index % 3 == 1);
      if (index % 3 != 1) stated_lost++;
      @(posedge clk);
    end
    meas_valid <= 0;
    close_period(0);
    if (take_beats > 0)
      $display(
          "INFO %0d beats from cycle %0d, the first take from the full queue",
          take_beats,
          take_cycle
      );

    // Periods on time from here, once the queue has emptied
    wait_until(take_cycle + 200);
    frame_beats(1, 12);
    frame_at(start + 2 * frame_cycles, 0, 12);
    frame_at(start + 3 * frame_cycles, 0, 4);
    wait_until(start + 3 * frame_cycles + DRAIN_DELAY + 1000);
    $display("MEASURE input queue full: lost %0d, stated %0d, queue at most %0d of 32", stat_lost,
             stated_lost, input_level_max);
    $display("MEASURE input queue full: first lost beat in cycle %0d, stat_lost from cycle %0d",
             first_lost_cycle, lost_seen_cycles.size() > 0 ? lost_seen_cycles[0] : -1);
    if (stat_lost != stated_lost || lost_seen_cycles.size() != stated_lost) begin
      $display("ERROR %0d beats lost, stated %0d", stat_lost, stated_lost);
      failures++;
    end
    if (lost_seen_cycles.size() == 0 || lost_seen_cycles[0] != first_lost_cycle + 1) begin
      $display("ERROR stat_lost does not count the first lost beat from the cycle after it");
      failures++;
    end
    if (input_level_max != INPUT_DEPTH) begin
      $display("ERROR input queue reached %0d, not 32", input_level_max);
      failures++;
    end
  endtask

  // Period of a synchronization beat of a frame by its age in frame starts, -1 when the beat is
  // late and -2 when it is of the coming frame
  function automatic int age_period(int frame);
    int age = ((frame_index - frame) % 256 + 256) % 256;
    int opened = frame_index - period_first[open_period];
    int near;
    int far;
    int ready;
    if (frame_index < 0) return -1;
    if (age == 255) return -2;
    if (age <= (opened > 255 ? 255 : opened)) return open_period;
    if (open_period == 0) return -1;
    ready = drain_ready(open_period - 1);
    if (cycles >= ready - 20 && cycles <= ready + 20)
      $fatal(
          1,
          "bench: beat of frame %0d too near the drain start of period %0d",
          frame,
          open_period - 1
      );
    if (cycles > ready) return -1;
    near = frame_index - period_first[open_period] + 1;
    far  = frame_index - period_first[open_period-1];
    if (near > 255) near = 255;
    if (far > 255) far = 255;
    return (age >= near && age <= far) ? open_period - 1 : -1;
  endfunction

  // Beats of the coming frame, placed once their frame has started
  int coming_cause[$];
  int coming_terminal[$];
  int coming_frame[$];
  int coming_fraction[$];
  int coming_frequency[$];
  int age_placed[int];

  // Count a placed beat in its period
  function automatic void age_place(int period, int cause, int terminal, int fraction,
                                    int frequency);
    accumulate(period, terminal, cause, cause == 0 ? fraction : 0, frequency);
    if (!age_placed.exists(period)) age_placed[period] = 0;
    age_placed[period]++;
  endfunction

  // One synchronization beat of a frame, placed by the age rule
  task automatic age_beat(int cause, int terminal, int frame);
    int period = age_period(frame);
    int fraction = $urandom_range(0, 65535);
    int frequency = cause == 0 ? $urandom_range(0, 2000) - 1000 : 0;
    @(posedge clk);
    if (period == -1) begin
      expected_late++;
    end else if (period == -2) begin
      coming_cause.push_back(cause);
      coming_terminal.push_back(terminal);
      coming_frame.push_back(frame);
      coming_fraction.push_back(fraction);
      coming_frequency.push_back(frequency);
    end else begin
      age_place(period, cause, terminal, fraction, frequency);
    end
    present(BMCD_TYPE_SYNC, cause, terminal, (FIRST_FRAME + frame) % 256, fraction, frequency);
    pause(4);
  endtask

  // Place the moved beats after the frame start, ahead of any new beat
  function automatic void place_coming();
    while (coming_frame.size() > 0) begin
      int period = age_period(coming_frame.pop_front());
      if (period < 0) $fatal(1, "bench: a moved beat is in no period after its frame start");
      age_place(period, coming_cause.pop_front(), coming_terminal.pop_front(),
                coming_fraction.pop_front(), coming_frequency.pop_front());
    end
  endfunction

  // Last cycle with plan_erasing high
  int erasing_last = -1;

  always @(posedge clk) if (rst_n && plan_erasing) erasing_last = cycles;

  // Beats of one frame of the storm, by the frame in progress
  task automatic storm_beats();
    int frame = frame_index;
    int ages[6] = '{0, 1, 7, 50, 99, 100};

    // Closed period of frame 2 at ages up to 254
    if (frame inside {4, 40, 120, 200, 250, 256}) begin
      age_beat(0, 3000, 2);
      age_beat(BMCD_CAUSE_RELOCK, 3001, 2);
    end

    // Frames before the closed period are late
    if (frame inside {10, 100, 200, 254, 255}) begin
      age_beat(BMCD_CAUSE_RELOCK, 3010, 1);
      if (frame < 255) age_beat(0, 3010, 0);
    end

    // Open period before its count stops at 255
    if (frame inside {3, 60, 150, 240}) begin
      age_beat(0, 3000, frame);
      age_beat(BMCD_CAUSE_RELOCK, 3002, frame - 1);
      age_beat(0, 3003, frame - (frame - 3 < 40 ? frame - 3 : 40));
    end

    // Frame 258 carries the number of frame 2 and is first the coming frame
    if (frame == 257) age_beat(BMCD_CAUSE_RELOCK, 3001, 258);

    // Open period past 256 frames at ages 0 to 100, and frame 258 again
    if (frame inside {259, 262, 270, 285, 300}) begin
      foreach (ages[index])
      age_beat(index % 2 ? BMCD_CAUSE_RELOCK : 0, 3000 + index % 4, frame - ages[index]);
      age_beat(0, 3003, 258);
      age_beat(BMCD_CAUSE_RELOCK, 3001, 258);
    end
  endtask

  // Re-locks every few hundred cycles keep an erasure run going, so the closed period waits for
  // its drain while the open period runs on past 256 frames
  task automatic run_long_on();
    int start;
    int storm_start;
    int storm_frames;
    int storm_gap;
    int erase_pulse;
    int last_strobe;
    int closing;
    int expected_cycle;
    if (!$value$plusargs("storm_frames=%d", storm_frames)) storm_frames = 300;
    if (!$value$plusargs("storm_gap=%d", storm_gap)) storm_gap = 600;
    if (!$value$plusargs("erase_pulse=%d", erase_pulse)) erase_pulse = 0;
    tready <= 1;

    // Periods 0, 1 and 2 of one frame each, on time
    strobe_now();
    start = frame_start_cycle[0];
    frame_beats(0, 6);
    for (int frame = 1; frame < 3; frame++) begin
      wait_until(start + frame * frame_cycles);
      strobe_now();
      close_period(frame - 1);
      frame_beats(frame, 6);
    end
    age_beat(0, 3000, 2);
    age_beat(BMCD_CAUSE_NO_SIGNAL, 3001, 2);

    // Frame 3 closes period 2, and an erasure run holds its drain back from 100 cycles later
    wait_until(start + 3 * frame_cycles);
    strobe_now();
    if (!period_opened) $fatal(1, "bench: frame 3 was meant to open period 3");
    storm_start = frame_start_cycle[3];
    if (erase_pulse == 0)
      erasure_run(storm_start + 100, storm_start + storm_frames * storm_gap + 300);
    else erasure_run(storm_start + 100, storm_start + 100 + erase_pulse);
    wait_until(storm_start + 250);
    storm_beats();

    // Frame starts every storm_gap cycles run period 3 on
    $display("INFO %0d frame starts %0d cycles apart from cycle %0d, erasure pulses of %0d cycles",
             storm_frames, storm_gap, storm_start, erase_pulse);
    for (int index = 1; index <= storm_frames; index++) begin
      wait_until(storm_start + index * storm_gap);
      strobe_now();
      if (period_opened) $fatal(1, "bench: frame %0d was meant to run period 3 on", frame_index);
      place_coming();
      if (erase_pulse != 0)
        erasure_run(frame_start_cycle[frame_index] + 100,
                    frame_start_cycle[frame_index] + 100 + erase_pulse);
      wait_until(frame_start_cycle[frame_index] + 250);
      storm_beats();
      if (index % 50 == 0)
        $display(
            "INFO frame %0d, period 3 has run %0d frames, late %0d",
            frame_index,
            frame_index - 2,
            stat_late
        );
    end
    close_period(2);
    last_strobe = frame_start_cycle[frame_index];

    // An on-time frame start after the drain of period 2 closes period 3, and the next one
    // closes period 4
    wait_until(last_strobe + frame_cycles);
    strobe_now();
    if (!period_opened) $fatal(1, "bench: frame %0d was meant to close period 3", frame_index);
    closing = frame_start_cycle[frame_index];
    close_period(3);
    frame_beats(frame_index, 4);
    wait_until(last_strobe + 2 * frame_cycles);
    strobe_now();
    close_period(4);
    wait_until(last_strobe + 2 * frame_cycles + DRAIN_DELAY + 1000);

    // Each drain starts 8,193 cycles after the later of its closing frame start and the last
    // cycle of the erasure run, and its first report is on the port 7 cycles after that
    $display("MEASURE long run on: %0d period ends held, late %0d of %0d stated, lost %0d",
             held_ends, stat_late, expected_late, stat_lost);
    $display(
        "MEASURE long run on: beats placed in periods 2 and 3: %0d and %0d, reports %0d and %0d",
        age_placed.exists(2) ? age_placed[2] : 0, age_placed.exists(3) ? age_placed[3] : 0,
        order[2].size(), order[3].size());
    foreach (order[2][index])
      $display(
          "MEASURE period 2 terminal %0d: count %0d, missed %0d",
          order[2][index],
          periods[2][order[2][index]].count,
          periods[2][order[2][index]].missed
      );
    foreach (order[3][index])
      if (order[3][index] >= 3000)
        $display(
            "MEASURE period 3 terminal %0d: count %0d, missed %0d",
            order[3][index],
            periods[3][order[3][index]].count,
            periods[3][order[3][index]].missed
        );
    if (held_ends != storm_frames) begin
      $display("ERROR %0d period ends held, the storm was meant to hold %0d", held_ends,
               storm_frames);
      failures++;
    end
    expected_cycle = erasing_last + DRAIN_DELAY + 8;
    $display(
        "MEASURE long run on: plan_erasing last high in cycle %0d, first report of period 2 in cycle %0d, stated %0d",
        erasing_last, period_first_report.exists(2) ? period_first_report[2] : -1, expected_cycle);
    if (!period_first_report.exists(2) || period_first_report[2] != expected_cycle) begin
      $display("ERROR period 2 not drained 8,193 cycles after the end of the erasure run");
      failures++;
    end
    expected_cycle = closing + DRAIN_DELAY + 8;
    $display(
        "MEASURE long run on: period 3 closed in cycle %0d, first report in cycle %0d, stated %0d",
        closing, period_first_report.exists(3) ? period_first_report[3] : -1, expected_cycle);
    if (!period_first_report.exists(3) || period_first_report[3] != expected_cycle) begin
      $display("ERROR period 3 not drained 8,193 cycles after its closing frame start");
      failures++;
    end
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
        else if (test == "burst" || test == "early_strobe" || test == "input_queue_full" ||
                 test == "coming_frame" || test == "run_on" || test == "erasure" ||
                 test == "wait_past_drain" || test == "long_run_on")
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
    end else if (test == "coming_frame") begin
      run_coming();
    end else if (test == "run_on") begin
      run_on();
    end else if (test == "erasure") begin
      run_erasure();
    end else if (test == "wait_past_drain") begin
      run_wait_past_drain();
    end else if (test == "long_run_on") begin
      run_long_on();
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
    if ((test != "input_queue_full" && stat_lost != 0) || drop_events != stat_dropped) failures++;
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
