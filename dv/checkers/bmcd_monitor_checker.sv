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
    input logic        meas_valid,
    input logic [ 1:0] meas_type,
    input logic [ 2:0] meas_cause,
    input logic        meas_outside,
    input logic        stat_rpt_drop_event
);

  `include "bmcd_defs.vh"

  localparam int PERIOD_FRAMES_ADDRESS = 'h408;
  // Edges after which a planned outcome must have reached the report port
  localparam longint ACQ_DUE = 120000;
  localparam longint REPORT_DUE = 60000;

  wire [1:0] desc_type = desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
  wire [11:0] desc_terminal = desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W];
  wire [5:0] desc_slot = desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
  wire [4:0] desc_ts = desc[BMCD_DESC_TS_LSB+:BMCD_TS_W];
  wire [7:0] desc_frame = desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];

  longint edge_count = 0;
  int period_setting = 4;
  int frames_started = 0;
  // Correction periods since reset, by first frame number
  int period_first[$];
  int period_run[$];
  int period_length[$];
  longint period_close[$];
  // Synchronization bursts by frame and terminal, acquisition bursts by burst key
  int sync_planned[int];
  longint acq_pending[int];
  bit reported[string];
  longint sync_bursts = 0;
  longint acq_bursts = 0;
  longint sync_beats = 0;
  longint acq_beats = 0;
  int drops = 0;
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

  // Planned synchronization bursts of a terminal over the frames of a period
  function automatic int planned(int first, int run, int terminal);
    int count;
    int key;
    count = 0;
    for (int k = 0; k < run; k++) begin
      key = ((first + k) % 256) * 4096 + terminal;
      if (sync_planned.exists(key)) count += sync_planned[key];
    end
    return count;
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
    index = -1;
    for (int i = period_first.size() - 1; i >= 0 && index < 0; i--)
    if (period_close[i] >= 0 && period_first[i] % 256 == frame) index = i;
    if (index < 0) begin
      $error("monitor checker: timing report for frame %0d, no closed period starts there", frame);
      return;
    end
    name = $sformatf("%0d/%0d", period_first[index], terminal);
    if (reported.exists(name)) $error("monitor checker: second timing report %s", name);
    reported[name] = 1;
    if (int'(beat0[39:32]) + int'(beat0[47:40]) != planned(
            period_first[index], period_run[index], terminal
        ))
      $error(
          "monitor checker: terminal %0d reports %0d measured and %0d missed, %0d planned",
          terminal,
          beat0[39:32],
          beat0[47:40],
          planned(
              period_first[index], period_run[index], terminal
          )
      );
    timing_checked++;
  endfunction

  always @(posedge clk) begin
    int key;
    if (!rst_n) begin
      period_setting = 4;
      frames_started = 0;
      period_first.delete();
      period_run.delete();
      period_length.delete();
      period_close.delete();
      sync_planned.delete();
      acq_pending.delete();
      reported.delete();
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

      // Periods open and close at frame starts
      if (frame_start) begin
        if (period_first.size() > 0 && period_close[$] < 0 && period_run[$] < period_length[$])
          period_run[$]++;
        else begin
          if (period_first.size() > 0) period_close[$] = edge_count + 1;
          period_first.push_back(frames_started);
          period_run.push_back(1);
          period_close.push_back(-1);
          period_length.push_back(clamp_frames(period_setting));
        end
        frames_started++;
      end

      // Planned monitor bursts as plan issues them
      if (desc_valid && desc_type == BMCD_TYPE_SYNC) begin
        key = int'(desc_frame) * 4096 + int'(desc_terminal);
        sync_planned[key] = sync_planned.exists(key) ? sync_planned[key] + 1 : 1;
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
    int overdue;
    int due;
    overdue = 0;
    foreach (acq_pending[k]) if (acq_pending[k] < edge_count - ACQ_DUE) overdue++;
    due = 0;
    foreach (period_first[i]) begin
      if (period_close[i] < 0 || period_close[i] > edge_count - REPORT_DUE) continue;
      for (int terminal = 0; terminal < 4096; terminal++)
      if (planned(
              period_first[i], period_run[i], terminal
          ) > 0 && !reported.exists(
              $sformatf("%0d/%0d", period_first[i], terminal)
          ))
        due++;
    end
    $display(
        "INFO monitor checker saw %0d timing reports and %0d acquisition records, %0d and %0d overdue, %0d dropped",
        timing_checked, acq_checked, due, overdue, drops);
    if (due + overdue > drops)
      $error(
          "monitor checker: %0d planned outcomes never reached the report port, %0d dropped",
          due + overdue,
          drops
      );
  end

endmodule

bind bmcd_top bmcd_monitor_checker monitor_checker (.*);
