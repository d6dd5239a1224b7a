// Lane slot index
//
// Included inside a module body that declares LANE_BIT, the slot bit that
// picks the lane.

// Slot number within the lane
function [4:0] slot_index;
  input [5:0] slot;
  integer bit_number;
  integer out_bit;
  begin
    slot_index = 5'd0;
    out_bit = 0;
    for (bit_number = 0; bit_number < 6; bit_number = bit_number + 1) begin
      if (bit_number != LANE_BIT) begin
        slot_index[out_bit] = slot[bit_number];
        out_bit = out_bit + 1;
      end
    end
  end
endfunction
