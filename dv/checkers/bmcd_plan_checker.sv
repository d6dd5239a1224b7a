// Plan invariants

module bmcd_plan_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_start,
    input logic        cutoff,
    input logic        shadow_bank,
    input logic        issue_bank,
    input logic        pending,
    input logic        taken,
    input logic        desc_valid,
    input logic [67:0] desc
);

  `include "bmcd_defs.vh"

  logic seen_reg;
  logic settled_reg;
  logic [18:0] last_key_reg;
  int starts_reg;

  wire [7:0] frame = desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire [10:0] position = {desc[BMCD_DESC_TS_LSB+:BMCD_TS_W], desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W]};
  wire [7:0] frame_step = frame - last_key_reg[18:11];
  wire [3:0] flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];

  // Mark the first cycle whose $past lies after reset
  always_ff @(posedge clk) begin
    if (!rst_n) settled_reg <= 1'b0;
    else settled_reg <= 1'b1;
  end

  // Track the last issued entry and the frame starts since it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
      last_key_reg <= '0;
      starts_reg <= 0;
    end else if (desc_valid) begin
      seen_reg <= 1'b1;
      last_key_reg <= {frame, position};
      starts_reg <= int'(frame_start);
    end else if (frame_start) begin
      starts_reg <= starts_reg + 1;
    end
  end

  // Swaps only at frame start and cutoff
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && (shadow_bank != $past(
      shadow_bank
  )) |-> $past(
      frame_start
  ))
  else $error("shadow bank changed outside a frame start");

  assert property (@(posedge clk) disable iff (!rst_n) settled_reg && (issue_bank != $past(
      issue_bank
  )) |-> $past(
      cutoff
  ))
  else $error("issue bank changed outside a cutoff");

  assert property (@(posedge clk) disable iff (!rst_n) !(pending && taken))
  else $error("commit pending while the previous one waits for its frame start");

  // Issue reads the shadow bank only between a take and the next frame start
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_bank == issue_bank) |-> taken)
  else $error("issue bank is the shadow bank outside a taken commit");

  // A taken commit has swapped the issue bank and waits for its frame start
  formal_bank_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> (shadow_bank == issue_bank))
  else $error("commit taken without its issue bank swap");

  // Entries leave in issue order, so none is issued twice. An empty plan may stay active for any
  // number of frames, so the wrapping frame field is unwrapped around the count of frame starts
  // since the last descriptor. This is exact while descriptors stay within 127 frames of the
  // time base.
  wire [7:0] frame_offset = frame_step - starts_reg[7:0];
  longint frame_distance;

  always_comb frame_distance = longint'(starts_reg) + longint'($signed(frame_offset));

  assert property (@(posedge clk) disable iff (!rst_n) (desc_valid && seen_reg) |->
      (frame_distance > 0 || (frame_distance == 0 && position > last_key_reg[10:0])))
  else
    $error(
        "descriptor for frame %0d entry %0d is not after frame %0d entry %0d",
        frame,
        position,
        last_key_reg[18:11],
        last_key_reg[10:0]
    );

  // Erasure descriptors of a run leave at most one per 8 cycles
  localparam int RUN_SPACING = 8;
  int since_erasure_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) since_erasure_reg <= RUN_SPACING;
    else if (desc_valid && flags[BMCD_FLAG_RELOCK]) since_erasure_reg <= 1;
    else if (since_erasure_reg < RUN_SPACING) since_erasure_reg <= since_erasure_reg + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_valid && flags[BMCD_FLAG_RELOCK] |-> since_erasure_reg >= RUN_SPACING)
  else $error("erasure descriptor %0d cycles after the previous one", since_erasure_reg);

  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && (flags[BMCD_FLAG_RELOCK] ||
      flags[BMCD_FLAG_PLAN_ERROR]) |-> flags[BMCD_FLAG_ERASE])
  else $error("erasure flag missing");

endmodule
