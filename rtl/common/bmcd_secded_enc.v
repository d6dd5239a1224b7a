// SECDED encoder

module bmcd_secded_enc #(
    parameter integer DATA_W  = 32,
    parameter integer CHECK_W = (DATA_W <= 26) ? 6 : ((DATA_W <= 57) ? 7 : 8)
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  `include "bmcd_secded.vh"

  localparam [DATA_W*CHECK_W-1:0] COLUMNS = bmcd_secded_columns(DATA_W);

  reg     [CHECK_W-1:0] parity;
  integer               row;
  integer               column;

  // Take parity over each row of the matrix
  always @(*) begin
    for (row = 0; row < CHECK_W; row = row + 1) begin
      parity[row] = 1'b0;
      for (column = 0; column < DATA_W; column = column + 1) begin
        if (COLUMNS[column*CHECK_W+row]) begin
          parity[row] = parity[row] ^ data[column];
        end
      end
    end
  end

  assign check = parity;

endmodule
