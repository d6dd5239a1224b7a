// Top-level port bundle

interface bmcd_top_if (
    input logic clk
);

  logic        rst_n;

  logic        s_beam_tvalid;
  logic [31:0] s_beam_tdata;
  logic        frame_strobe;

  logic        m_soft_tvalid;
  logic        m_soft_tready;
  logic [63:0] m_soft_tdata;
  logic        m_soft_tlast;

  logic        m_report_tvalid;
  logic        m_report_tready;
  logic [63:0] m_report_tdata;
  logic        m_report_tlast;

  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  logic        s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pslverr;

  logic        irq;

  // Edge counter, holds the number of the edge just passed once its NBAs settle
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
