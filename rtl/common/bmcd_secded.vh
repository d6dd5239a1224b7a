// Hsiao SECDED matrix

// List the columns of all data bits, data bit 0 lowest
// The including module declares DATA_W and CHECK_W. Odd-weight columns are
// taken in order of weight from 3 up, and in increasing value within a weight.
function [DATA_W*CHECK_W-1:0] bmcd_secded_columns;
  input integer data_width;
  integer weight;
  integer value;
  integer ones;
  integer position;
  integer count;
  begin
    bmcd_secded_columns = {(DATA_W * CHECK_W) {1'b0}};
    count = 0;
    for (weight = 3; weight <= CHECK_W; weight = weight + 2) begin
      for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
        ones = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          ones = ones + ((value >> position) & 1);
        end
        if (ones == weight && count < data_width) begin
          bmcd_secded_columns[count*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
          count = count + 1;
        end
      end
    end
  end
endfunction
