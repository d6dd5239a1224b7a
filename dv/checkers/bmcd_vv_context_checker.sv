// Demodulator context store checker

module bmcd_vv_context_checker #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ram_enable,
    input logic             ram_write,
    input logic [      4:0] ram_address,
    input logic [      4:0] head_index,
    input logic             loading,
    input logic [WIDTH-1:0] write_data,
    input logic             head_valid,
    input logic             access,
    input logic             sequence_enable
);

  // Mark the first cycle whose $stable lies after reset
  logic settled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_reg <= 1'b0;
    else settled_reg <= 1'b1;
  end

  // The macro write lands one cycle after its decision, on unchanged data
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && ram_write |-> $stable(
      write_data
  ))
  else $error("vv context word changed between its write-back and the macro write");

  // Every load takes the head slot's word, read two cycles before
  logic       read_one_reg;
  logic       read_two_reg;
  logic [4:0] address_one_reg;
  logic [4:0] address_two_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_one_reg <= 1'b0;
      read_two_reg <= 1'b0;
    end else begin
      read_one_reg <= ram_enable && !ram_write;
      read_two_reg <= read_one_reg;
    end
    address_one_reg <= ram_address;
    address_two_reg <= address_one_reg;
  end

  wire head_read = read_two_reg && address_two_reg == head_index;

  assert property (@(posedge clk) disable iff (!rst_n) loading |-> head_read)
  else $error("vv context load without a read of slot index %0d", head_index);

  // The sequencer clock runs on a waiting head, which every access needs
  assert property (@(posedge clk) disable iff (!rst_n) access |-> head_valid)
  else $error("vv context access under way with no head waiting");

  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> sequence_enable)
  else $error("vv context head waiting with the sequencer clock off");

endmodule

bind bmcd_vv_context bmcd_vv_context_checker #(
    .WIDTH(WIDTH)
) vv_context_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ram_enable     (ram_enable_reg),
    .ram_write      (ram_write_reg),
    .ram_address    (ram_address_reg),
    .head_index     (head_index),
    .loading        (loading),
    .write_data     (write_data),
    .head_valid     (head_valid),
    .access         (state_reg != ST_RUN || ram_enable_reg),
    .sequence_enable(sequence_enable)
);
