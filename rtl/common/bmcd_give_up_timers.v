// Per-slot give-up timers

module bmcd_give_up_timers #(
    parameter integer UNITS    = 16,
    parameter integer LANE_BIT = 5,
    parameter integer LANE     = 0
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       unit_start,
    input  wire       arm,
    input  wire [5:0] arm_slot,
    input  wire       take,
    output reg        due,
    output reg  [5:0] due_slot
);

  localparam [4:0] LAST_AGE = UNITS[4:0];

  `include "bmcd_lane_slot.vh"

  // Slot number of a lane index
  function [5:0] lane_slot;
    input [4:0] index;
    integer bit_number;
    integer in_bit;
    begin
      lane_slot = 6'd0;
      in_bit = 0;
      for (bit_number = 0; bit_number < 6; bit_number = bit_number + 1) begin
        if (bit_number == LANE_BIT) begin
          lane_slot[bit_number] = LANE[0];
        end else begin
          lane_slot[bit_number] = index[in_bit];
          in_bit = in_bit + 1;
        end
      end
    end
  endfunction

  wire    [ 4:0] arm_index = slot_index(arm_slot);

  reg     [ 4:0] due_index;
  reg     [31:0] armed_reg;
  reg     [ 4:0] age_reg                          [0:31];
  integer        candidate;
  integer        timer;

  // Lowest slot whose timer has run out
  always @(*) begin
    due       = 1'b0;
    due_index = 5'd0;
    for (candidate = 31; candidate >= 0; candidate = candidate - 1) begin
      if (armed_reg[candidate] && age_reg[candidate] == LAST_AGE) begin
        due       = 1'b1;
        due_index = candidate[4:0];
      end
    end
    due_slot = lane_slot(due_index);
  end

  // Arm, count unit starts, disarm when taken
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 32'd0;
      for (timer = 0; timer < 32; timer = timer + 1) begin
        age_reg[timer] <= 5'd0;
      end
    end else begin
      for (timer = 0; timer < 32; timer = timer + 1) begin
        if (arm && arm_index == timer[4:0]) begin
          armed_reg[timer] <= 1'b1;
          age_reg[timer]   <= 5'd0;
        end else if (take && due_index == timer[4:0]) begin
          armed_reg[timer] <= 1'b0;
        end else if (unit_start && armed_reg[timer] && age_reg[timer] != LAST_AGE) begin
          age_reg[timer] <= age_reg[timer] + 5'd1;
        end
      end
    end
  end

endmodule
