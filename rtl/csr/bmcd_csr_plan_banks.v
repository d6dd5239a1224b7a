// Plan banks

module bmcd_csr_plan_banks (
    input  wire        clk,
    input  wire        rst_n,
    output wire [ 1:0] sweep_busy,
    input  wire        shadow_bank,
    input  wire        issue_bank,
    input  wire        issue_req,
    input  wire [10:0] issue_address,
    output wire [31:0] issue_data,
    output wire        issue_error,
    input  wire        check_req,
    input  wire [10:0] check_address,
    output wire        check_grant,
    output wire [31:0] check_data,
    output wire        check_error,
    input  wire        apb_req,
    input  wire        apb_write,
    input  wire [10:0] apb_address,
    input  wire [31:0] apb_wdata,
    input  wire [ 1:0] apb_flip,
    output wire        apb_done,
    output wire [31:0] apb_rdata,
    output wire        apb_double,
    input  wire        upset_req,
    input  wire        upset_bank,
    input  wire [10:0] upset_address,
    input  wire [38:0] upset_mask,
    output wire        upset_done,
    input  wire [ 1:0] scrub_tick,
    output wire [ 1:0] scrub_wrap,
    output wire [ 1:0] read_single,
    output wire [ 1:0] read_double,
    output wire [10:0] error_address_0,
    output wire [10:0] error_address_1
);

  localparam integer BANKS = 2;
  localparam integer ENTRY_W = 32;
  localparam integer ADDRESS_W = 11;

  reg  [          2:0] issue_bank_pipe_reg;
  reg  [          2:0] check_bank_pipe_reg;

  wire [    BANKS-1:0] bank_done;
  wire [  ENTRY_W-1:0] bank_rdata          [0:BANKS-1];
  wire [    BANKS-1:0] bank_double;
  wire [  ENTRY_W-1:0] bank_unit_data      [0:BANKS-1];
  wire [    BANKS-1:0] bank_unit_double;
  wire [  ENTRY_W-1:0] bank_aux_data       [0:BANKS-1];
  wire [    BANKS-1:0] bank_aux_double;
  wire [    BANKS-1:0] bank_aux_grant;
  wire [    BANKS-1:0] bank_upset_done;
  wire [ADDRESS_W-1:0] bank_error_address  [0:BANKS-1];
  genvar index;

  // One macro per bank
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      bmcd_csr_ecc_ram #(
          .DATA_W      (ENTRY_W),
          .DEPTH       (2048),
          .ADDR_W      (ADDRESS_W),
          .UNIT_LATENCY(3)
      ) bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .sweep_busy   (sweep_busy[index]),
          .unit_req     (issue_req & (issue_bank == index)),
          .unit_address (issue_address),
          .unit_data    (bank_unit_data[index]),
          .unit_double  (bank_unit_double[index]),
          .aux_req      (check_req & (shadow_bank == index)),
          .aux_address  (check_address),
          .aux_grant    (bank_aux_grant[index]),
          .aux_data     (bank_aux_data[index]),
          .aux_double   (bank_aux_double[index]),
          .apb_req      (apb_req & (shadow_bank == index)),
          .apb_write    (apb_write),
          .apb_address  (apb_address),
          .apb_wdata    (apb_wdata),
          .apb_flip     (apb_flip),
          .apb_done     (bank_done[index]),
          .apb_rdata    (bank_rdata[index]),
          .apb_double   (bank_double[index]),
          .upset_req    (upset_req & (upset_bank == index)),
          .upset_address(upset_address),
          .upset_mask   (upset_mask),
          .upset_done   (bank_upset_done[index]),
          .scrub_tick   (scrub_tick[index]),
          .scrub_wrap   (scrub_wrap[index]),
          .read_single  (read_single[index]),
          .read_double  (read_double[index]),
          .read_address (bank_error_address[index])
      );
    end
  endgenerate

  // Route plan reads by the bank they went to
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_bank_pipe_reg <= 3'd0;
      check_bank_pipe_reg <= 3'd0;
    end else begin
      issue_bank_pipe_reg <= {issue_bank_pipe_reg[1:0], issue_bank};
      check_bank_pipe_reg <= {check_bank_pipe_reg[1:0], shadow_bank};
    end
  end

  assign issue_data = bank_unit_data[issue_bank_pipe_reg[2]];
  assign issue_error = bank_unit_double[issue_bank_pipe_reg[2]];
  assign check_grant = bank_aux_grant[shadow_bank];
  assign check_data = bank_aux_data[check_bank_pipe_reg[2]];
  assign check_error = bank_aux_double[check_bank_pipe_reg[2]];

  // APB reaches the shadow bank, the upset the bank it was aimed at
  assign apb_done = bank_done[shadow_bank];
  assign apb_rdata = bank_rdata[shadow_bank];
  assign apb_double = bank_double[shadow_bank];
  assign upset_done = bank_upset_done[upset_bank];

  assign error_address_0 = bank_error_address[0];
  assign error_address_1 = bank_error_address[1];

endmodule
