// One-port fakeram behaviour

module bmcd_fakeram_model #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] memory[0:DEPTH-1];
  integer             word;

  // Access on the rising edge
  // A write also drives the written word onto rd_out. With ce_in low the
  // macro ignores the edge and rd_out keeps its value.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
        $display("%m: warning: ce_in %b we_in %b addr_in %h at %0t, contents lost", ce_in, we_in,
                 addr_in, $time);
        for (word = 0; word < DEPTH; word = word + 1) begin
          memory[word] <= {WIDTH{1'bx}};
        end
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
