// Report checker

module bmcd_rpt_checker #(
    parameter int RECORD_DEPTH   = 16,
    parameter int RECORD_COUNT_W = 5,
    parameter int INPUT_DEPTH    = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_meas_valid,
    input logic [               5:0] meas_count,
    input logic [               1:0] state_reg,
    input logic                      work_bank_reg,
    input logic                      drain_active_reg,
    input logic                      sweep_reg,
    input logic                      meas_pop,
    input logic                      m_report_tvalid,
    input logic                      m_report_tready,
    input logic [              63:0] m_report_tdata,
    input logic                      m_report_tlast,
    input logic                      record_push,
    input logic                      dropped,
    input logic [RECORD_COUNT_W-1:0] record_count,
    input logic                      list_issue,
    input logic                      drain_record_valid,
    input logic                      hold_records,
    input logic                      period_end,
    input logic                      fill_bank_reg,
    input logic                      take_sync,
    input logic                      target_bank,
    input logic                      drain_start,
    input logic                      drain_finish,
    input logic                      take_late,
    input logic [               1:0] head_type,
    input logic [               7:0] head_frame,
    input logic                      frame_start,
    input logic [               7:0] frame_number,
    input logic [               7:0] cfg_period_frames,
    input logic                      plan_erasing,
    input logic [              11:0] work_terminal_reg,
    input logic                      work_new_reg,
    input logic                      entry_valid_reg,
    input logic [              11:0] entry_terminal_reg,
    input logic                      stat_clear_lost,
    input logic [              31:0] stat_lost
);

  int beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats <= 0;
    end else if (m_report_tvalid && m_report_tready) begin
      beats <= beats + 1;
    end
  end

  // AXI4-Stream holds a stalled beat
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_report_tvalid && !m_report_tready |=> m_report_tvalid && $stable(
      m_report_tdata
  ) && $stable(
      m_report_tlast
  ))
  else $error("rpt output changed while stalled");

  assert property (@(posedge clk) !rst_n |-> !m_report_tvalid)
  else $error("rpt output valid during reset");

  // Records are two beats, the second with tlast
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_report_tvalid |-> m_report_tlast == beats[0])
  else $error("rpt tlast on beat %0d", beats);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_report_tvalid && !m_report_tlast |-> m_report_tdata[1:0] inside {2'd1, 2'd2})
  else $error("rpt record kind %0d", m_report_tdata[1:0]);

  // Follow the periods from the frame starts
  localparam int DRAIN_DELAY = 8192;

  logic       started;
  logic       open_bank;
  logic [7:0] current;
  logic [7:0] open_starts;
  logic [7:0] closed_near;
  logic [7:0] closed_far;
  int         frames_run;
  int         frames_due;
  logic       holding;
  logic       drain_begun;
  int         quiet;

  wire        closed_bank = !open_bank;
  wire        run_done = frames_run >= frames_due;
  wire        ends_now = started && frame_start && run_done && !holding;
  wire        reload = ends_now || (plan_erasing && holding && !drain_begun);

  function automatic int clamp_frames(logic [7:0] value);
    return value == 0 ? 1 : value > 128 ? 128 : int'(value);
  endfunction

  // Count one more frame start, stopping at 255
  function automatic logic [7:0] one_more(logic [7:0] count);
    return count == 8'd255 ? count : count + 8'd1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b0;
      open_bank   <= 1'b0;
      frames_run  <= 0;
      frames_due  <= 1;
      holding     <= 1'b0;
      drain_begun <= 1'b0;
      quiet       <= 0;
    end else begin
      if (frame_start && !started) begin
        started     <= 1'b1;
        current     <= frame_number;
        open_starts <= 8'd0;
        frames_run  <= 1;
        frames_due  <= clamp_frames(cfg_period_frames);
      end else if (ends_now) begin
        open_bank   <= closed_bank;
        current     <= frame_number;
        open_starts <= 8'd0;
        closed_near <= 8'd1;
        closed_far  <= one_more(open_starts);
        frames_run  <= 1;
        frames_due  <= clamp_frames(cfg_period_frames);
        holding     <= 1'b1;
        drain_begun <= 1'b0;
      end else if (frame_start) begin
        current     <= frame_number;
        open_starts <= one_more(open_starts);
        closed_near <= one_more(closed_near);
        closed_far  <= one_more(closed_far);
        frames_run  <= frames_run + 1;
      end
      if (drain_start) drain_begun <= 1'b1;
      if (drain_finish) holding <= 1'b0;
      quiet <= reload ? 0 : quiet + 1;
    end
  end

  // A period ends exactly when it has run its frames and the other bank has been drained
  assert property (@(posedge clk) disable iff (!rst_n) period_end == ends_now)
  else
    $error(
        "rpt period end %0d after %0d of %0d frames with the other bank held %0d",
        period_end,
        frames_run,
        frames_due,
        holding
    );

  assert property (@(posedge clk) disable iff (!rst_n) started |-> fill_bank_reg == open_bank)
  else $error("rpt fills bank %0d, the open period is in bank %0d", fill_bank_reg, open_bank);

  // A bank is never drained and updated at once
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(drain_active_reg && state_reg != 2'd0 && work_bank_reg == closed_bank))
  else $error("rpt updated bank %0d while draining it", closed_bank);

  // A drain starts once per closed period, exactly when its bank is ready and not in use
  wire ready = holding && !drain_begun && quiet >= DRAIN_DELAY;
  wire closed_busy = (state_reg != 2'd0 && work_bank_reg == closed_bank) ||
      (take_sync && target_bank == closed_bank);

  assert property (@(posedge clk) disable iff (!rst_n) drain_start == (ready && !closed_busy))
  else
    $error(
        "rpt drain start %0d, bank held %0d begun %0d, %0d quiet cycles, in use %0d",
        drain_start,
        holding,
        drain_begun,
        quiet,
        closed_busy
    );

  assert property (@(posedge clk) disable iff (!rst_n) drain_finish |-> holding && drain_begun)
  else $error("rpt drain ended with no drain begun");

  // Place each synchronization beat by its age in frame starts, and move one of the coming frame
  // aside. Ages 0 to 254 go to the open period when within its frame starts, else to the closed
  // period when within the frame starts since its last and its first frame.
  wire [7:0] age = current - head_frame;
  wire head_sync = head_type == 2'd2;
  wire coming = started && age == 8'd255;
  wire in_open = started && age <= open_starts;
  wire in_closed = holding && !drain_begun && age >= closed_near && age <= closed_far;

  assert property (@(posedge clk) disable iff (!rst_n) take_sync || take_late |-> !coming)
  else $error("rpt placed a beat of frame %0d before its frame start", head_frame);

  assert property (@(posedge clk) disable iff (!rst_n)
                   take_sync || take_late |-> take_late == (!in_open && !in_closed))
  else
    $error(
        "rpt late %0d for a beat of frame %0d, frame in progress %0d",
        take_late,
        head_frame,
        current
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   take_sync |-> target_bank == (in_open ? open_bank : closed_bank))
  else
    $error(
        "rpt placed a beat of age %0d in bank %0d, open period %0d frame starts, closed %0d to %0d",
        age,
        target_bank,
        open_starts,
        closed_near,
        closed_far
    );

  // Follow the next-frame queue by the frames of its beats
  localparam int NEXT_DEPTH = 8;

  logic [7:0] moved                                                    [$];
  wire        move = meas_pop && head_sync && coming;
  wire        due = moved.size() > 0 && 8'(moved[0] - current) != 8'd1;
  wire        idle = !sweep_reg && state_reg == 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved.delete();
    end else if (move) begin
      moved.push_back(head_frame);
    end else if ((take_sync || take_late) && due) begin
      void'(moved.pop_front());
    end
  end

  // Moves go to a queue with room, and every beat of the coming frame at the head is moved
  assert property (@(posedge clk) disable iff (!rst_n) move |-> moved.size() < NEXT_DEPTH && !due)
  else $error("rpt moved a beat of frame %0d with %0d beats queued", head_frame, moved.size());

  assert property (@(posedge clk) disable iff (!rst_n)
                   idle && !due && meas_count != 0 && head_sync && coming &&
                   moved.size() < NEXT_DEPTH |-> meas_pop)
  else $error("rpt left a beat of frame %0d at the head with room to move it", head_frame);

  // Due beats are placed first, oldest first, and only once their frame has started
  assert property (@(posedge clk) disable iff (!rst_n) due |-> !meas_pop)
  else $error("rpt took from the input queue while a beat of the next-frame queue was due");

  assert property (@(posedge clk) disable iff (!rst_n)
                   due && idle |-> (take_sync || take_late) && head_frame == moved[0])
  else $error("rpt did not place the due beat of frame %0d", moved[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (take_sync || take_late) && !due |-> meas_pop)
  else $error("rpt placed a beat from the next-frame queue before its frame start");

  // Track the entries that are not zero
  bit nonzero[2][4096];
  int nonzero_count[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (nonzero[bank, terminal]) nonzero[bank][terminal] <= 1'b0;
      nonzero_count <= '{0, 0};
    end else begin
      if (state_reg == 2'd2 && !nonzero[work_bank_reg][work_terminal_reg]) begin
        nonzero[work_bank_reg][work_terminal_reg] <= 1'b1;
        nonzero_count[work_bank_reg] <= nonzero_count[work_bank_reg] + 1;
      end
      if (drain_active_reg && entry_valid_reg && nonzero[closed_bank][entry_terminal_reg]) begin
        nonzero[closed_bank][entry_terminal_reg] <= 1'b0;
        nonzero_count[closed_bank] <= nonzero_count[closed_bank] - 1;
      end
    end
  end

  // An entry joins the list exactly when it stops being zero
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg == 2'd2 |-> work_new_reg == !nonzero[work_bank_reg][work_terminal_reg])
  else
    $error(
        "rpt list append %0d for terminal %0d of bank %0d",
        work_new_reg,
        work_terminal_reg,
        work_bank_reg
    );

  // A drain leaves its bank all zero
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_finish |-> nonzero_count[closed_bank] == 0)
  else
    $error(
        "rpt drain of bank %0d left %0d entries outside its list",
        closed_bank,
        nonzero_count[closed_bank]
    );

  // Nothing is taken before the sweep ends
  assert property (@(posedge clk) disable iff (!rst_n) sweep_reg |-> !meas_pop && !drain_active_reg)
  else $error("rpt used a bank during the reset sweep");

  // Count the input queue. A beat is lost when 32 beats are held at the start of its cycle, even
  // if the head is taken in that cycle, because room is judged before the take.
  int   held;
  logic lose;

  assign lose = s_meas_valid && held >= INPUT_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held - int'(meas_pop) + int'(s_meas_valid && !lose);
    end
  end

  // A beat is lost exactly at a full queue, and every other beat is held until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) int'(meas_count) == held)
  else $error("rpt input queue holds %0d beats, %0d arrived and were not taken", meas_count, held);

  assert property (@(posedge clk) disable iff (!rst_n) meas_pop |-> held > 0)
  else $error("rpt took a beat from an empty input queue");

  // Every lost beat is in stat_lost from the cycle after it
  logic [31:0] lost_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_expected <= '0;
    end else if (stat_clear_lost) begin
      lost_expected <= 32'(lose);
    end else if (lose && lost_expected != 32'hFFFF_FFFF) begin
      lost_expected <= lost_expected + 32'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) stat_lost == lost_expected)
  else $error("rpt stat_lost %0d, %0d beats lost", stat_lost, lost_expected);

  // A stall is remembered until the record queue has emptied
  logic stalled_reg;
  wire  stalling = m_report_tvalid && !m_report_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_reg <= 1'b0;
    end else if (stalling) begin
      stalled_reg <= 1'b1;
    end else if (record_count == '0 && !record_push) begin
      stalled_reg <= 1'b0;
    end
  end

  // Records are dropped only within six cycles of tready low
  int ready_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_age <= 0;
    end else if (!m_report_tready) begin
      ready_age <= 0;
    end else if (ready_age < 1000) begin
      ready_age <= ready_age + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> !m_report_tready || ready_age < 6)
  else $error("rpt dropped a record with tready high for %0d cycles", ready_age + 1);

  // Count the drain's records in flight, from the list read to the queue
  int   in_flight;
  logic ready_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
      ready_reg <= 1'b0;
    end else begin
      in_flight <= in_flight + int'(list_issue) - int'(drain_record_valid);
      ready_reg <= m_report_tready;
    end
  end

  // After a cycle with tready high a record waits exactly while the queue lacks room for it and
  // for the records in flight, and never otherwise
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_records == (ready_reg && int'(record_count) + in_flight >= RECORD_DEPTH))
  else
    $error(
        "rpt hold %0d with %0d records queued and %0d in flight",
        hold_records,
        record_count,
        in_flight
    );

  // Without a stall the queue stays far from full
  assert property (@(posedge clk) disable iff (!rst_n) !stalled_reg |-> record_count <= 8)
  else $error("rpt record queue at %0d without a stall", record_count);

endmodule

bind bmcd_rpt bmcd_rpt_checker #(
    .RECORD_DEPTH  (RECORD_DEPTH),
    .RECORD_COUNT_W(RECORD_COUNT_W)
) rpt_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_meas_valid      (s_meas_valid),
    .meas_count        (meas_count),
    .state_reg         (state_reg),
    .work_bank_reg     (work_bank_reg),
    .drain_active_reg  (drain_active_reg),
    .sweep_reg         (sweep_reg),
    .meas_pop          (meas_pop),
    .m_report_tvalid   (m_report_tvalid),
    .m_report_tready   (m_report_tready),
    .m_report_tdata    (m_report_tdata),
    .m_report_tlast    (m_report_tlast),
    .record_push       (record_push),
    .dropped           (dropped),
    .record_count      (record_count),
    .list_issue        (list_issue),
    .drain_record_valid(drain_record_valid),
    .hold_records      (hold_records),
    .period_end        (period_end),
    .fill_bank_reg     (fill_bank_reg),
    .take_sync         (take_sync),
    .target_bank       (target_bank),
    .drain_start       (drain_start),
    .drain_finish      (drain_finish),
    .take_late         (take_late),
    .head_type         (head_type),
    .head_frame        (head_frame),
    .frame_start       (frame_start),
    .frame_number      (frame_number),
    .cfg_period_frames (cfg_period_frames),
    .plan_erasing      (plan_erasing),
    .work_terminal_reg (work_terminal_reg),
    .work_new_reg      (work_new_reg),
    .entry_valid_reg   (entry_valid_reg),
    .entry_terminal_reg(entry_terminal_reg),
    .stat_clear_lost   (stat_clear_lost),
    .stat_lost         (stat_lost)
);
