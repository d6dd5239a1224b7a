// Slot phase table

module bmcd_csr_phase (
    input  wire        clk,
    input  wire        rst_n,
    output wire        sweep_busy,
    input  wire        phase_req,
    input  wire [ 5:0] phase_slot,
    output wire [15:0] phase_word,
    input  wire        apb_req,
    input  wire        apb_write,
    input  wire [ 5:0] apb_address,
    input  wire [15:0] apb_wdata,
    output wire        apb_done,
    output wire [15:0] apb_rdata
);

  reg  [ 5:0] sweep_slot_reg;
  reg         sweep_reg;
  reg         apb_reg;
  reg         valid_reg;

  wire        apb_read;
  wire        apb_write_grant;
  wire [15:0] read_data;

  // APB reads wait for a cycle without a unit read
  assign apb_read = apb_req & ~apb_write & ~phase_req & ~apb_reg & ~sweep_reg;
  assign apb_write_grant = apb_req & apb_write & ~apb_reg & ~sweep_reg;

  bmcd_ram_1r1w #(
      .DEPTH     (64),
      .WIDTH     (16),
      .OUTPUT_REG(0)
  ) phase (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (phase_req | apb_read),
      .read_address (phase_req ? phase_slot : apb_address),
      .read_data    (read_data),
      .write_enable (sweep_reg | apb_write_grant),
      .write_address(sweep_reg ? sweep_slot_reg : apb_address),
      .write_data   (sweep_reg ? 16'd0 : apb_wdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_slot_reg <= 6'd0;
      sweep_reg <= 1'b1;
      apb_reg <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      if (sweep_reg) begin
        sweep_slot_reg <= sweep_slot_reg + 1'b1;
        sweep_reg <= ~&sweep_slot_reg;
      end
      apb_reg   <= apb_read | apb_write_grant;
      valid_reg <= phase_req & ~sweep_reg;
    end
  end

  assign sweep_busy = sweep_reg;
  assign apb_done   = apb_reg;
  assign apb_rdata  = read_data;
  assign phase_word = valid_reg ? read_data : 16'd0;

endmodule
