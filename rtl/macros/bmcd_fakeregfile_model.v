// Two-port fakeregfile behaviour

module bmcd_fakeregfile_model #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] memory[0:DEPTH-1];
  integer             word;

  // Read port
  // A read and a write of one word on the same edge return the old word.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
        $display("%m: warning: ren_in %b raddr_in %h at %0t", ren_in, raddr_in, $time);
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end
  end

  // Write port, wmask_in high bits written
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        $display("%m: warning: wen_in %b waddr_in %h at %0t, contents lost", wen_in, waddr_in,
                 $time);
        for (word = 0; word < DEPTH; word = word + 1) begin
          memory[word] <= {WIDTH{1'bx}};
        end
      end else begin
        memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
      end
    end
  end

endmodule
