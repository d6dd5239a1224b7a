// Top-level invariant checker

module bmcd_top_checker
  import bmcd_env_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        s_beam_tvalid,
    input logic [31:0] s_beam_tdata,
    input logic        frame_strobe,
    input logic        m_soft_tvalid,
    input logic        m_soft_tready,
    input logic [63:0] m_soft_tdata,
    input logic        m_soft_tlast,
    input logic        m_report_tvalid,
    input logic        m_report_tready,
    input logic [63:0] m_report_tdata,
    input logic        m_report_tlast,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [ 2:0] s_apb_pprot,
    input logic        s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pslverr,
    input logic        irq
);

  // Cycles from a frame start to the first read setup that shows its bank swap, plus the access
  localparam int BANK_SHOWN = 3;

  longint edge_count = 0;
  bit in_record = 0;
  int records_of[string];
  int checked = 0;
  bit bank_known = 0;
  bit bank = 0;
  longint bank_edge = 0;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Track the cycles already spent in reset. The register starts clear, because $past(rst_n) at
  // the first edge returns the random initial value.
  bit in_reset_reg = 1'b0;

  always @(posedge clk) in_reset_reg <= !rst_n;

  // Stream valids low whenever rst_n is low
  assert property (@(posedge clk) !rst_n |-> !m_soft_tvalid && !m_report_tvalid)
  else $error("top checker: stream valid while rst_n is low");

  // Outputs in reset after its first edge, and in the first cycle after it
  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !m_soft_tvalid && !m_report_tvalid &&
      !irq)
  else $error("top checker: output valid or irq during reset");

  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !s_apb_pready && !s_apb_pslverr &&
      s_apb_prdata == 0)
  else $error("top checker: APB response during reset");

  assert property (@(posedge clk) $rose(rst_n) |-> !m_soft_tvalid && !m_report_tvalid && !irq)
  else $error("top checker: output valid in the first cycle after reset");

  // AXI4-Stream outputs hold while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_soft_tvalid && !m_soft_tready |=> m_soft_tvalid && $stable(m_soft_tdata) &&
      $stable(m_soft_tlast))
  else $error("top checker: packer beat changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_report_tvalid && !m_report_tready |=> m_report_tvalid &&
      $stable(m_report_tdata) && $stable(m_report_tlast))
  else $error("top checker: report beat changed while stalled");

  // PSLVERR only with PREADY in an access phase
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready)
  else $error("top checker: PSLVERR outside a completing access");

  // One record per planned burst, made under its own frame's plan
  always @(posedge clk) begin
    string key;
    int planned;
    int epoch;
    int number;
    bmcd_frame frame;
    if (!rst_n) begin
      in_record <= 0;
    end else if (m_soft_tvalid && m_soft_tready) begin
      if (!in_record) begin
        epoch = bmcd_top_expect::epoch();

        // Key by the newest frame of the tag whose burst has no record yet. The 8-bit tag repeats
        // every 256 frames, and re-locks can hold a burst's record back that long.
        number = int'(m_soft_tdata[31:24]);
        key = $sformatf("%0d:%0d/%0d/%0d", epoch, number, m_soft_tdata[23:19], m_soft_tdata[5:0]);
        if (bmcd_top_expect::schedule != null) begin
          bit first = 1;
          for (int i = bmcd_top_expect::schedule.frames.size() - 1; i >= 0; i--) begin
            string candidate;
            frame = bmcd_top_expect::schedule.frames[i];
            if (frame.epoch != epoch || frame.tag_frame() != number) continue;
            if (frame.start > edge_count + 1) continue;
            candidate = $sformatf("%0d:%0d/%0d/%0d", epoch, frame.number, m_soft_tdata[23:19],
                                  m_soft_tdata[5:0]);
            if (first) key = candidate;
            first = 0;
            if (!records_of.exists(candidate)) begin
              key = candidate;
              break;
            end
          end
        end
        planned = bmcd_top_expect::planned(epoch, int'(m_soft_tdata[31:24]),
                                           int'(m_soft_tdata[23:19]), int'(m_soft_tdata[5:0]),
                                           edge_count + 1);
        // A plan error on issue may erase any entry, planned or not, that was given an upset
        if (planned == 0 && !(m_soft_tdata[46:44] == BMCD_CAUSE_PLAN_ERROR &&
                              bmcd_top_expect::upset(epoch, int'(m_soft_tdata[23:19]),
                                                     int'(m_soft_tdata[5:0]))))
          $error("top checker: record %s for no planned data burst", key);
        if (records_of.exists(key)) $error("top checker: second record for burst %s", key);
        records_of[key] = 1;
        checked <= checked + 1;
      end
      in_record <= !m_soft_tlast;
    end
  end

  // The active bank changes only with a plan that became active at a frame start. A read
  // returns the bank of its setup cycle, which shows a swap at frame start F from F + 2, so a
  // read ending on edge A sees the frame starts up to A - 3.
  always @(posedge clk) begin
    int swaps;
    // Reset makes bank 0 active
    if (!rst_n) begin
      bank_known <= 1;
      bank <= 0;
      bank_edge <= edge_count + 1;
    end else if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
        !s_apb_pslverr && s_apb_paddr[15:2] == 14'(REG_PLAN_STATUS >> 2)) begin
      if (bank_known) begin
        swaps = bmcd_top_expect::swaps_between(bmcd_top_expect::epoch(), bank_edge,
                                               edge_count + 1 - BANK_SHOWN);
        if (swaps >= 0 && (swaps % 2) != int'(s_apb_prdata[PLAN_ACTIVE_BANK] ^ bank))
          $error("top checker: active bank went %0d to %0d with %0d plan swaps at frame starts",
                 bank, s_apb_prdata[PLAN_ACTIVE_BANK], swaps);
      end
      bank_known <= 1;
      bank <= s_apb_prdata[PLAN_ACTIVE_BANK];
      bank_edge <= edge_count + 1 - BANK_SHOWN;
    end
  end

  final $display("INFO top checker saw %0d records", checked);

endmodule
