// Monitor outcome checker

module bmcd_monitor_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        m_report_tvalid,
    input logic        m_report_tready,
    input logic [63:0] m_report_tdata,
    input logic        m_report_tlast,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        desc_valid,
    input logic [67:0] desc,
    input logic        frame_start,
    input logic [ 7:0] frame_number,
    input logic        meas_valid,
    input logic [ 1:0] meas_type,
    input logic [ 2:0] meas_cause,
    input logic        meas_outside,
    input logic [11:0] meas_terminal,
    input logic [ 7:0] meas_frame,
    input logic        stat_rpt_drop_event,
    input logic [31:0] stat_rpt_late,
    input logic        status_erasing
);

  `include "bmcd_defs.vh"

  localparam int PERIOD_FRAMES_ADDRESS = 'h408;
  localparam longint DRAIN_READY = 8193;
  // Edges after which a planned outcome must have reached the report port
  localparam longint ACQ_DUE = 120000;
  localparam longint REPORT_DUE = 60000;
  // Allowances of this checker. The input queue of 32 beats empties within QUEUE_ALLOWANCE
  // cycles once its head may be taken, beats taken for a ready bank delay its drain start by less
  // than START_ALLOWANCE, and acquisition records and the hold rule stretch a drain by less than
  // DRAIN_ALLOWANCE. A value too small shows up as a false error.
  localparam longint QUEUE_ALLOWANCE = 1000;
  localparam longint START_ALLOWANCE = 100;
  localparam longint DRAIN_ALLOWANCE = 2000;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  wire [1:0] desc_type = desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
  wire [11:0] desc_terminal = desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W];
  wire [5:0] desc_slot = desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
  wire [4:0] desc_ts = desc[BMCD_DESC_TS_LSB+:BMCD_TS_W];
  wire [7:0] desc_frame = desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];

  longint edge_count = 0;
  int period_setting = 4;
  // Correction periods since reset, in order, so period p lies in bank p mod 2. A period's
  // frames are also counted by their frame starts since reset (period_start).
  int period_first[$];
  int period_start[$];
  int period_run[$];
  int period_length[$];
  longint period_close[$];
  int period_terminals[$];
  bit period_terminal_seen[longint];
  // Earliest and latest first cycle of the drain rule, moved on by plan_erasing
  longint period_ready[$];
  longint period_ready_most[$];
  // Frame in progress by number and by frame starts since reset, -1 before the first frame_start
  int frame_now = -1;
  int frame_index = -1;
  // Synchronization beats on their way to the report unit. A beat of the coming frame has no
  // period until that frame starts, and waiting_from is the first such beat.
  longint beat_cycle[$];
  int beat_terminal[$];
  int beat_frame[$];
  int beat_period[$];
  longint beat_unblock[$];
  int waiting_from = -1;
  // Synchronization bursts by frame index and terminal, acquisition bursts by burst key
  int sync_planned[longint];
  longint acq_pending[int];
  int reported[string];
  bit saturated[string];
  longint sync_bursts = 0;
  longint acq_bursts = 0;
  longint sync_beats = 0;
  longint acq_beats = 0;
  int drops = 0;
  int late_counted = 0;
  logic [31:0] late_previous = 0;
  int timing_checked = 0;
  int acq_checked = 0;
  bit second_beat = 0;
  logic [63:0] first_beat;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Measurement beats name a monitor burst with a legal outcome
  assert property (@(posedge clk) disable iff (!rst_n)
                   meas_valid |-> meas_type == BMCD_TYPE_SYNC || meas_type == BMCD_TYPE_ACQ)
  else $error("monitor checker: measurement beat of type %0d", meas_type);

  assert property (@(posedge clk) disable iff (!rst_n)
                   meas_valid && meas_outside |-> meas_type == BMCD_TYPE_ACQ &&
      (meas_cause == BMCD_CAUSE_NONE || meas_cause == BMCD_CAUSE_NO_SIGNAL))
  else $error("monitor checker: outside flag on type %0d cause %0d", meas_type, meas_cause);

  assert property (@(posedge clk) disable iff (!rst_n)
                   meas_valid |-> meas_cause == BMCD_CAUSE_NONE ||
      meas_cause == BMCD_CAUSE_NO_SIGNAL || meas_cause == BMCD_CAUSE_PLAN_ERROR ||
      meas_cause == BMCD_CAUSE_RELOCK || meas_cause == BMCD_CAUSE_NO_MONITOR)
  else $error("monitor checker: measurement cause %0d", meas_cause);

  function automatic int clamp_frames(int value);
    if (value == 0) return 1;
    if (value > 128) return 128;
    return value;
  endfunction

  function automatic longint earliest(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic int saturate(int count);
    return count > 255 ? 255 : count;
  endfunction

  // Frame starts back from the frame in progress to the latest frame of a number, 255 for the
  // coming frame
  function automatic int age_of(int frame);
    return (frame_now - frame + 256) % 256;
  endfunction

  // Frame index that a frame number stands for
  function automatic int index_of(int frame);
    int age;
    age = age_of(frame);
    return age == 255 ? frame_index + 1 : frame_index - age;
  endfunction

  // Planned synchronization bursts of a terminal over the frames of a period
  function automatic int planned(int p, int terminal);
    longint key;
    int count;
    count = 0;
    for (int k = 0; k < period_run[p]; k++) begin
      key = longint'(period_start[p] + k) * 4096 + longint'(terminal);
      if (sync_planned.exists(key)) count += sync_planned[key];
    end
    return count;
  endfunction

  // First cycle from which a period's bank can be drained
  function automatic longint ready(int p);
    return period_close[p] < 0 ? NEVER : period_ready[p];
  endfunction

  // Latest cycle in which the drain of a period can start
  function automatic longint start_most(int p);
    return period_close[p] < 0 ? NEVER : period_ready_most[p] + START_ALLOWANCE;
  endfunction

  // A beat of a period is surely late once the next period has ended
  function automatic longint next_close(int p);
    if (p + 1 >= period_close.size() || period_close[p+1] < 0) return NEVER;
    return period_close[p+1];
  endfunction

  // Surely taken before its period's drain starts
  function automatic bit in_time(int i);
    int p;
    longint latest;
    p = beat_period[i];
    if (p < 0) return 0;
    latest = (beat_cycle[i] > beat_unblock[i] ? beat_cycle[i] : beat_unblock[i]) + 1 +
        QUEUE_ALLOWANCE;
    return latest <= ready(p);
  endfunction

  // Earliest end of a drain, two cycles per terminal surely in its bank
  function automatic longint drain_end_least(int p);
    bit seen[int];
    if (period_close[p] < 0) return NEVER;
    foreach (beat_period[i]) if (beat_period[i] == p && in_time(i)) seen[beat_terminal[i]] = 1;
    return ready(p) + (seen.size() == 0 ? 1 : 2 * seen.size() + 2);
  endfunction

  // Latest end of a drain
  // A bank that took no beat starts its drain in its ready cycle and ends it one cycle later.
  function automatic longint drain_end_most(int p);
    if (period_close[p] < 0) return NEVER;
    if (period_terminals[p] == 0) return ready(p) + 1;
    return start_most(p) + 2 * period_terminals[p] + 2 + DRAIN_ALLOWANCE;
  endfunction

  // Surely late: of no period, after the next period has ended, or after the drain has started.
  // A beat still waiting for its frame at the end is left undecided.
  function automatic bit late(int i);
    int p;
    p = beat_period[i];
    if (p == -2) return 0;
    if (p < 0 || beat_cycle[i] >= next_close(p)) return 1;
    return beat_cycle[i] > start_most(p);
  endfunction

  // A period that has run its frames runs on while the other bank holds an undrained period
  function automatic bit runs_on(int p, longint now);
    if (p < 1) return 0;
    if (drain_end_least(p - 1) >= now) return 1;
    if (drain_end_most(p - 1) < now) return 0;
    $error("monitor checker: cannot tell whether the period of frame %0d runs on at edge %0d",
           period_first[p], now);
    return 0;
  endfunction

  // Period of a synchronization beat by the frame starts since its frame started. The open
  // period takes ages up to its own count of frame starts and the closed period those from its
  // count since its last frame started to its count since its first. Any other beat is late, and
  // it is noted in the older period that ran its frame, -1 for none.
  function automatic int period_of(int frame);
    int last;
    int age;
    int open_count;
    int since_last;
    int since_first;
    int index;
    int p;
    last = period_first.size() - 1;
    if (last < 0 || frame_index < 0) return -1;
    age = age_of(frame);

    // Open and closed period by their saturating counts
    open_count = saturate(frame_index - period_start[last]);
    if (age <= open_count) return last;
    if (last >= 1) begin
      since_last  = saturate(frame_index - period_start[last] + 1);
      since_first = saturate(frame_index - period_start[last-1]);
      if (age >= since_last && age <= since_first) return last - 1;
    end

    // Find the older period of a late beat
    index = frame_index - age;
    p = last - 2;
    while (p >= 0 && period_start[p] > index) p--;
    return (p >= 0 && index < period_start[p] + period_run[p]) ? p : -1;
  endfunction

  // Note a beat in its period's count of terminals
  function automatic void count_terminal(int p, int terminal);
    if (p < 0 || period_terminal_seen.exists(longint'(p) * 4096 + longint'(terminal))) return;
    period_terminal_seen[longint'(p)*4096+longint'(terminal)] = 1;
    period_terminals[p]++;
  endfunction

  // One record off the report port
  function automatic void record(logic [63:0] beat0);
    int key;
    int index;
    int terminal;
    int frame;
    string name;
    terminal = int'(beat0[13:2]);
    frame = int'(beat0[21:14]);
    if (beat0[1:0] == 2'd2) begin
      key = (frame << 11) | (int'(beat0[37:32]) << 5) | int'(beat0[44:40]);
      if (!acq_pending.exists(key))
        $error(
            "monitor checker: acquisition record of frame %0d slot %0d time slot %0d, none pending",
            frame,
            beat0[37:32],
            beat0[44:40]
        );
      else acq_pending.delete(key);
      acq_checked++;
      return;
    end
    // Take the latest closed period of that first frame whose drain can have started
    index = -1;
    for (int i = period_first.size() - 1; i >= 0 && index < 0; i--)
    if (period_close[i] >= 0 && period_ready[i] <= edge_count && period_first[i] == frame)
      index = i;
    if (index < 0) begin
      $error("monitor checker: timing report for frame %0d, no closed period starts there", frame);
      return;
    end
    name = $sformatf("%0d/%0d", index, terminal);
    if (reported.exists(name)) $error("monitor checker: second timing report %s", name);
    reported[name]  = int'(beat0[39:32]) + int'(beat0[47:40]);
    saturated[name] = beat0[39:32] == 8'hFF || beat0[47:40] == 8'hFF;
    timing_checked++;
  endfunction

  always @(posedge clk) begin
    longint frame_key;
    int key;
    int last;
    int p;
    if (!rst_n) begin
      period_setting = 4;
      period_first.delete();
      period_start.delete();
      period_run.delete();
      period_length.delete();
      period_close.delete();
      period_terminals.delete();
      period_terminal_seen.delete();
      period_ready.delete();
      period_ready_most.delete();
      frame_now   = -1;
      frame_index = -1;
      beat_cycle.delete();
      beat_terminal.delete();
      beat_frame.delete();
      beat_period.delete();
      beat_unblock.delete();
      waiting_from  = -1;
      late_counted  = 0;
      late_previous = 0;
      sync_planned.delete();
      acq_pending.delete();
      reported.delete();
      saturated.delete();
      sync_bursts = 0;
      acq_bursts  = 0;
      sync_beats  = 0;
      acq_beats   = 0;
      second_beat = 0;
    end else begin
      // Period length as software set it
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr &&
          s_apb_paddr == 16'(PERIOD_FRAMES_ADDRESS))
        period_setting = int'(s_apb_pwdata[7:0]);

      // Open and close periods
      if (frame_start) begin
        last = period_first.size() - 1;
        frame_now = int'(frame_number);
        frame_index++;
        if (last >= 0 && (period_run[last] < period_length[last] || runs_on(last, edge_count)))
          period_run[last]++;
        else begin
          if (last >= 0) begin
            period_close[last] = edge_count;
            period_ready[last] = edge_count + DRAIN_READY;
            period_ready_most[last] = edge_count + DRAIN_READY;
          end
          period_first.push_back(int'(frame_number));
          period_start.push_back(frame_index);
          period_run.push_back(1);
          period_length.push_back(clamp_frames(period_setting));
          period_close.push_back(-1);
          period_terminals.push_back(0);
          period_ready.push_back(NEVER);
          period_ready_most.push_back(NEVER);
        end

        // Place the beats of the frame that starts
        if (waiting_from >= 0) begin
          for (int i = waiting_from; i < beat_cycle.size(); i++)
          if (beat_period[i] == -2) begin
            beat_unblock[i] = edge_count;
            beat_period[i]  = period_of(beat_frame[i]);
            count_terminal(beat_period[i], beat_terminal[i]);
          end
          waiting_from = -1;
        end
      end

      // Erasure runs hold back the drain of the closed bank
      if (status_erasing && period_close.size() >= 2) begin
        last = period_close.size() - 2;
        if (edge_count < period_ready[last]) period_ready[last] = edge_count + DRAIN_READY;
        if (edge_count < period_ready_most[last] + START_ALLOWANCE)
          period_ready_most[last] = edge_count + DRAIN_READY;
      end

      // Planned monitor bursts as plan issues them
      if (desc_valid && desc_type == BMCD_TYPE_SYNC) begin
        frame_key = longint'(index_of(int'(desc_frame))) * 4096 + longint'(desc_terminal);
        sync_planned[frame_key] = sync_planned.exists(frame_key) ? sync_planned[frame_key] + 1 : 1;
        sync_bursts++;
      end
      if (desc_valid && desc_type == BMCD_TYPE_ACQ) begin
        key = (int'(desc_frame) << 11) | (int'(desc_slot) << 5) | int'(desc_ts);
        if (acq_pending.exists(key))
          $error(
              "monitor checker: acquisition burst %0d/%0d/%0d issued twice",
              desc_frame,
              desc_ts,
              desc_slot
          );
        acq_pending[key] = edge_count + 1;
        acq_bursts++;
      end

      // No outcome without a burst
      if (meas_valid && meas_type == BMCD_TYPE_SYNC) sync_beats++;
      if (meas_valid && meas_type == BMCD_TYPE_ACQ) acq_beats++;
      if (sync_beats > sync_bursts || acq_beats > acq_bursts)
        $error(
            "monitor checker: %0d and %0d outcomes for %0d and %0d planned bursts",
            sync_beats,
            acq_beats,
            sync_bursts,
            acq_bursts
        );

      // Note synchronization beats by period. A beat of the coming frame gets its period when
      // that frame starts.
      if (meas_valid && meas_type == BMCD_TYPE_SYNC) begin
        if (frame_now >= 0 && age_of(int'(meas_frame)) == 255) begin
          p = -2;
          if (waiting_from < 0) waiting_from = beat_cycle.size();
        end else begin
          p = period_of(int'(meas_frame));
          count_terminal(p, int'(meas_terminal));
        end
        beat_cycle.push_back(edge_count);
        beat_terminal.push_back(int'(meas_terminal));
        beat_frame.push_back(int'(meas_frame));
        beat_period.push_back(p);
        beat_unblock.push_back(0);
      end

      // Count late beats and drops
      if (stat_rpt_late != late_previous) begin
        if (stat_rpt_late == late_previous + 1 || stat_rpt_late == 1) late_counted++;
        late_previous = stat_rpt_late;
      end
      if (stat_rpt_drop_event) drops++;

      if (m_report_tvalid && m_report_tready) begin
        if (!second_beat) first_beat = m_report_tdata;
        else record(first_beat);
        second_beat = !second_beat;
      end
    end
  end

  // Outcomes that are due by the end of the run
  final begin
    int late_of[string];
    int undecided_of[string];
    int overdue;
    int due;
    int sure_late;
    int undecided;
    int bursts;
    int late_bursts;
    int undecided_bursts;
    int most;
    int least;
    int expected_late;
    string name;

    // Judge every synchronization beat
    sure_late = 0;
    undecided = 0;
    expected_late = 0;
    foreach (beat_cycle[i]) begin
      name = $sformatf("%0d/%0d", beat_period[i], beat_terminal[i]);
      if (late(i)) begin
        late_of[name] = late_of.exists(name) ? late_of[name] + 1 : 1;
        sure_late++;
        if (beat_cycle[i] + 1 + QUEUE_ALLOWANCE < edge_count) expected_late++;
      end else if (!in_time(i)) begin
        undecided_of[name] = undecided_of.exists(name) ? undecided_of[name] + 1 : 1;
        undecided++;
      end
    end

    // Check the reports of due periods
    overdue = 0;
    foreach (acq_pending[k]) if (acq_pending[k] < edge_count - ACQ_DUE) overdue++;
    due = 0;
    foreach (period_first[p]) begin
      if (period_close[p] < 0 || period_close[p] > edge_count - REPORT_DUE) continue;
      for (int terminal = 0; terminal < 4096; terminal++) begin
        name = $sformatf("%0d/%0d", p, terminal);
        bursts = planned(p, terminal);
        late_bursts = late_of.exists(name) ? late_of[name] : 0;
        undecided_bursts = undecided_of.exists(name) ? undecided_of[name] : 0;
        most = bursts - late_bursts;
        least = most - undecided_bursts;
        // A count stopped at 255 hides further bursts, so such a report is held to the upper
        // bound only
        if (!reported.exists(name)) begin
          if (least > 0) due++;
        end else if ((reported[name] < least && !saturated[name]) || reported[name] > most)
          $error(
              "monitor checker: terminal %0d reports %0d bursts of the period of frame %0d, %0d planned, %0d late, %0d undecided",
              terminal,
              reported[name],
              period_first[p],
              bursts,
              late_bursts,
              undecided_bursts
          );
      end
    end

    $display(
        "INFO monitor checker saw %0d timing reports and %0d acquisition records, %0d and %0d overdue, %0d dropped",
        timing_checked, acq_checked, due, overdue, drops);
    $display(
        "INFO monitor checker expects %0d late beats and leaves %0d undecided, RPT_LATE counted %0d",
        sure_late, undecided, late_counted);
    if (due + overdue > drops)
      $error(
          "monitor checker: %0d planned outcomes never reached the report port, %0d dropped",
          due + overdue,
          drops
      );
    if (late_counted < expected_late || late_counted > sure_late + undecided)
      $error(
          "monitor checker: RPT_LATE counted %0d, %0d to %0d expected",
          late_counted,
          expected_late,
          sure_late + undecided
      );
  end

endmodule

bind bmcd_top bmcd_monitor_checker monitor_checker (.*);
