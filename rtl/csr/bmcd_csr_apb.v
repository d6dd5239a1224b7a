// APB slave of the register block

module bmcd_csr_apb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [15:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    output reg         PREADY,
    output reg  [31:0] PRDATA,
    output reg         PSLVERR,
    output wire [13:0] address_word,
    input  wire        reg_hit,
    input  wire        reg_read_only,
    input  wire [31:0] reg_value,
    input  wire        status_locked,
    input  wire        shadow_bank,
    output wire        reg_write,
    output reg         write_reg,
    output reg  [13:0] word_reg,
    output reg  [31:0] wdata_reg,
    output reg         upset_bank_reg,
    output wire [ 4:0] table_req,
    input  wire        table_done,
    input  wire [31:0] table_rdata,
    input  wire        table_double
);

  `include "bmcd_defs.vh"

  localparam [9:0] LTS_MINIMUM = BMCD_LTS_MIN[9:0];
  localparam [4:0] DC_SHIFT_MIN = BMCD_DC_SHIFT_MIN[4:0];
  localparam [4:0] DC_SHIFT_MAX = BMCD_DC_SHIFT_MAX[4:0];

  // Register words with write checks
  localparam [13:0] WORD_FRAME_CFG = 14'h002;
  localparam [13:0] WORD_PLAN_COMMIT = 14'h004;
  localparam [13:0] WORD_INT_STATUS = 14'h008;
  localparam [13:0] WORD_PLAN_UPSET = 14'h00D;
  localparam [13:0] WORD_IN_CFG = 14'h040;

  // Targets, the tables in the order of table_req
  localparam [2:0] TARGET_PHASE = 3'd0;
  localparam [2:0] TARGET_COEF = 3'd1;
  localparam [2:0] TARGET_PLAN = 3'd2;
  localparam [2:0] TARGET_TERM = 3'd3;
  localparam [2:0] TARGET_UPSET = 3'd4;
  localparam [2:0] TARGET_REG = 3'd5;
  localparam [2:0] TARGET_NONE = 3'd7;

  reg  [ 2:0] target_reg;
  reg         access_reg;
  reg         mem_req_reg;

  wire        setup;
  wire        transfer_done;
  wire [31:0] strobe_mask;
  wire [31:0] merged;
  wire [ 2:0] target;
  wire        reg_refused;
  wire        mem_refused;
  wire        upset_start;
  wire        slave_enable;
  wire        slave_clk;

  // Address decode
  assign setup = PSEL & ~PENABLE;
  assign address_word = PADDR[15:2];
  assign target = (PADDR[15:12] == 4'h0) ? TARGET_REG : (PADDR[15:8] == 8'h10) ? TARGET_PHASE :
      (PADDR[15:11] == 5'b0010_0) ? TARGET_COEF : (PADDR[15:13] == 3'b010) ? TARGET_PLAN :
      (PADDR[15:14] == 2'b10) ? TARGET_TERM : TARGET_NONE;
  assign strobe_mask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
  assign merged = (reg_value & ~strobe_mask) | (PWDATA & strobe_mask);

  // Refusals known at setup
  assign reg_refused = ~reg_hit | (PWRITE & reg_read_only) |
      (PWRITE & (address_word == WORD_FRAME_CFG) & (status_locked | (merged[5:0] == 6'd0) |
      (merged[5:0] > 6'd32) | (merged[25:16] < LTS_MINIMUM))) |
      (PWRITE & (address_word == WORD_PLAN_COMMIT) & status_locked) |
      (PWRITE & (address_word == WORD_PLAN_UPSET) & merged[31] & status_locked) |
      (PWRITE & (address_word == WORD_IN_CFG) &
      ((merged[12:8] < DC_SHIFT_MIN) | (merged[12:8] > DC_SHIFT_MAX)));
  assign mem_refused = (target == TARGET_NONE) | (PWRITE & (PSTRB != 4'hF)) |
      (PWRITE & (target == TARGET_PLAN) & status_locked);

  // An upset write waits for the bank like a table access
  assign upset_start = PWRITE & (address_word == WORD_PLAN_UPSET) & merged[31] & ~reg_refused;

  // Transfer
  assign transfer_done = PSEL & PENABLE & PREADY;
  assign reg_write = transfer_done & write_reg &
      ((target_reg == TARGET_REG) | (target_reg == TARGET_UPSET)) & ~PSLVERR;

  // Clock the slave only while a transfer or its table access is open
  assign slave_enable = ~rst_n | PSEL | mem_req_reg;

  bmcd_clock_gate slave_gate (
      .clk        (clk),
      .enable     (slave_enable),
      .test_enable(1'b0),
      .gated_clk  (slave_clk)
  );

  always @(posedge slave_clk) begin
    if (!rst_n) begin
      PREADY <= 1'b0;
      PRDATA <= 32'd0;
      PSLVERR <= 1'b0;
      target_reg <= TARGET_REG;
      access_reg <= 1'b0;
      write_reg <= 1'b0;
      word_reg <= 14'd0;
      wdata_reg <= 32'd0;
      mem_req_reg <= 1'b0;
      upset_bank_reg <= 1'b0;
    end else begin
      if (transfer_done) begin
        PREADY <= 1'b0;
        PSLVERR <= 1'b0;
        access_reg <= 1'b0;
      end
      if (setup & ~access_reg) begin
        access_reg <= 1'b1;
        write_reg <= PWRITE;
        word_reg <= address_word;
        target_reg <= target;
        wdata_reg <= (target != TARGET_REG) ? PWDATA : (address_word == WORD_INT_STATUS) ?
            (PWDATA & strobe_mask) : merged;
        if (target == TARGET_REG & upset_start) begin
          target_reg <= TARGET_UPSET;
          upset_bank_reg <= ~shadow_bank;
          mem_req_reg <= 1'b1;
        end else if (target == TARGET_REG) begin
          PREADY  <= 1'b1;
          PSLVERR <= reg_refused;
          PRDATA  <= (reg_refused | PWRITE) ? 32'd0 : reg_value;
        end else if (mem_refused) begin
          PREADY  <= 1'b1;
          PSLVERR <= 1'b1;
          PRDATA  <= 32'd0;
        end else begin
          mem_req_reg <= 1'b1;
        end
      end
      if (mem_req_reg & table_done) begin
        mem_req_reg <= 1'b0;
        PREADY <= 1'b1;
        PSLVERR <= ~write_reg & table_double;
        PRDATA <= write_reg ? 32'd0 : table_rdata;
      end
    end
  end

  assign table_req = {5{mem_req_reg}} & (5'b00001 << target_reg);

  // Byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_offset = ^PADDR[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
