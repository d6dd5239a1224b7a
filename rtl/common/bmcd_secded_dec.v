// SECDED decoder

module bmcd_secded_dec #(
    parameter integer DATA_W  = 32,
    parameter integer CHECK_W = (DATA_W <= 26) ? 6 : ((DATA_W <= 57) ? 7 : 8)
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] corrected_data,
    output wire               single_error,
    output wire               double_error
);

  `include "bmcd_secded.vh"

  localparam [DATA_W*CHECK_W-1:0] COLUMNS = bmcd_secded_columns(DATA_W);

  wire [CHECK_W-1:0] expected_check;
  wire [CHECK_W-1:0] syndrome;
  wire [ DATA_W-1:0] data_flip;
  wire [CHECK_W-1:0] check_flip;
  genvar bit_index;

  // Form the syndrome
  bmcd_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) encoder (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ check;

  // Match the syndrome to one column
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_data
      assign data_flip[bit_index] = (syndrome == COLUMNS[bit_index*CHECK_W+:CHECK_W]);
    end

    for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin : g_check
      localparam [CHECK_W-1:0] UNIT = 1 << bit_index;
      assign check_flip[bit_index] = (syndrome == UNIT);
    end
  endgenerate

  // Correct and classify
  // An odd syndrome that matches no column comes from three or more
  // flipped bits and is reported as uncorrectable.
  assign corrected_data = data ^ data_flip;
  assign single_error   = |{data_flip, check_flip};
  assign double_error   = (|syndrome) & ~single_error;

endmodule
