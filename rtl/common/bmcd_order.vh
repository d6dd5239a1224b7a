// Search and time order helpers
//
// Included inside a module body after bmcd_defs.vh, in a module that declares
// ORDER_MASK_W, the width of the masks it searches.

localparam integer ORDER_INDEX_W = (ORDER_MASK_W > 1) ? $clog2(ORDER_MASK_W) : 1;

// Index of the lowest set bit, zero for an empty mask
function [ORDER_INDEX_W-1:0] lowest_index;
  input [ORDER_MASK_W-1:0] search_mask;
  integer search_bit;
  begin
    lowest_index = {ORDER_INDEX_W{1'b0}};
    for (search_bit = ORDER_MASK_W - 1; search_bit >= 0; search_bit = search_bit - 1) begin
      if (search_mask[search_bit]) begin
        lowest_index = search_bit[ORDER_INDEX_W-1:0];
      end
    end
  end
endfunction

// Lowest set bit as a one-hot mask, with a found bit on top
function [ORDER_MASK_W:0] lowest_one_hot;
  input [ORDER_MASK_W-1:0] search_mask;
  begin
    lowest_one_hot = {|search_mask, search_mask & (~search_mask + 1'b1)};
  end
endfunction

// Time order of (frame, tick) pairs within half the frame counter
function tick_not_before;
  input [BMCD_FRAME_W-1:0] event_frame;
  input [BMCD_TICK_W-1:0] event_tick;
  input [BMCD_FRAME_W-1:0] limit_frame;
  input [BMCD_TICK_W-1:0] limit_tick;
  reg [BMCD_FRAME_W-1:0] frame_difference;
  begin
    frame_difference = event_frame - limit_frame;
    if (frame_difference == {BMCD_FRAME_W{1'b0}}) begin
      tick_not_before = event_tick >= limit_tick;
    end else begin
      tick_not_before = ~frame_difference[BMCD_FRAME_W-1];
    end
  end
endfunction

// The same for units of 8 ticks
function not_before;
  input [BMCD_FRAME_W-1:0] event_frame;
  input [BMCD_TICK_W-4:0] event_unit;
  input [BMCD_FRAME_W-1:0] limit_frame;
  input [BMCD_TICK_W-4:0] limit_unit;
  begin
    not_before =
        tick_not_before(event_frame, {event_unit, 3'b000}, limit_frame, {limit_unit, 3'b000});
  end
endfunction
