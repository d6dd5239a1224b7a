// Erasure queue entries

module bmcd_post_erasure (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [ 5:0] write_slot,
    input  wire        write_erase,
    input  wire [67:0] write_desc,
    input  wire [63:0] pending,
    input  wire        frame_relock,
    input  wire        unit_start,
    input  wire [ 7:0] unit_frame,
    input  wire [14:0] unit_index,
    input  wire [63:0] slot_enable,
    input  wire        lane0_read,
    input  wire [ 4:0] lane0_slot,
    input  wire        lane1_read,
    input  wire [ 4:0] lane1_slot,
    input  wire        lane0_clear,
    input  wire [ 4:0] lane0_clear_slot,
    input  wire        lane1_clear,
    input  wire [ 4:0] lane1_clear_slot,
    input  wire        lane0_flush_done,
    input  wire        lane1_flush_done,
    input  wire        lane0_queue_empty,
    input  wire        lane1_queue_empty,
    output wire        expire,
    output wire [ 5:0] expire_slot,
    output wire        lane0_erase,
    output wire        lane1_erase,
    output wire [69:0] erase_record
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  localparam integer LANE_BIT = POST_LANE_SLOT_W;
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NONE = 2'd0;
  localparam [KIND_W-1:0] KIND_ERASED = 2'd1;
  localparam [KIND_W-1:0] KIND_REPLACED = 2'd2;
  localparam [KIND_W-1:0] KIND_EXPIRY = 2'd3;
  localparam integer ORDER_MASK_W = BMCD_SLOTS;

  `include "bmcd_order.vh"

  // A lane event on one slot
  function lane_hit;
    input [BMCD_SLOT_W-1:0] slot;
    input lane0_event;
    input [POST_LANE_SLOT_W-1:0] lane0_event_slot;
    input lane1_event;
    input [POST_LANE_SLOT_W-1:0] lane1_event_slot;
    begin
      if (slot[LANE_BIT]) begin
        lane_hit = lane1_event & (lane1_event_slot == slot[POST_LANE_SLOT_W-1:0]);
      end else begin
        lane_hit = lane0_event & (lane0_event_slot == slot[POST_LANE_SLOT_W-1:0]);
      end
    end
  endfunction

  reg [KIND_W-1:0] kind1_reg;
  reg [KIND_W-1:0] kind2_reg;
  reg [KIND_W-1:0] kind3_reg;
  reg [BMCD_SLOT_W-1:0] slot1_reg;
  reg [BMCD_SLOT_W-1:0] slot2_reg;
  reg [BMCD_SLOT_W-1:0] slot3_reg;
  reg hit1_reg;
  reg hit2_reg;
  reg hit3_reg;
  reg due3_reg;
  reg [BMCD_DESC_W-1:0] desc1_reg;
  reg [BMCD_DESC_W-1:0] desc2_reg;
  reg [BMCD_DESC_W-1:0] desc3_reg;
  reg [BMCD_SLOTS-1:0] noted_reg;
  reg [BMCD_SLOTS-1:0] owed_reg;
  reg [BMCD_FRAME_W-1:0] tag_frame_reg;
  reg [POST_UNIT_W-1:0] tag_unit_reg;
  wire [BMCD_DESC_W-1:0] shadow_desc;

  // Note the unlisted slots with a pending descriptor at each unit
  // A lane takes a check only while nothing of it is queued or on the way,
  // so expiries never crowd out the erasures of an issue.
  wire lane0_busy = (kind1_reg != KIND_NONE && !slot1_reg[LANE_BIT]) || (kind2_reg != KIND_NONE && !slot2_reg[LANE_BIT]) ||
      (kind3_reg != KIND_NONE && !slot3_reg[LANE_BIT]);
  wire lane1_busy = (kind1_reg != KIND_NONE && slot1_reg[LANE_BIT]) || (kind2_reg != KIND_NONE && slot2_reg[LANE_BIT]) ||
      (kind3_reg != KIND_NONE && slot3_reg[LANE_BIT]);
  wire lane0_open = lane0_queue_empty & ~lane0_busy;
  wire lane1_open = lane1_queue_empty & ~lane1_busy;
  wire [BMCD_SLOTS-1:0] ready = noted_reg & {{POST_LANE_SLOTS{lane1_open}}, {POST_LANE_SLOTS{lane0_open}}};
  wire check = ~write & ~unit_start & (ready != {BMCD_SLOTS{1'b0}});
  wire [BMCD_SLOT_W-1:0] check_slot = lowest_index(ready);
  wire noted_clk;

  bmcd_clock_gate noted_gate (
      .clk        (clk),
      .enable     (~rst_n | unit_start | check),
      .test_enable(1'b0),
      .gated_clk  (noted_clk)
  );

  always @(posedge noted_clk) begin
    if (!rst_n) begin
      noted_reg     <= {BMCD_SLOTS{1'b0}};
      tag_frame_reg <= {BMCD_FRAME_W{1'b0}};
      tag_unit_reg  <= {POST_UNIT_W{1'b0}};
    end else if (unit_start) begin
      noted_reg     <= pending & ~slot_enable & ~owed_reg;
      tag_frame_reg <= unit_frame;
      tag_unit_reg  <= unit_index;
    end else if (check) begin
      noted_reg[check_slot] <= 1'b0;
    end
  end

  // Slots that owe a flush since the last re-lock
  // A flush block ends the debt even when it finds nothing pending, because an
  // expiry queued in the re-lock cycle has already taken the descriptor.
  reg [BMCD_SLOTS-1:0] cleared;
  reg [BMCD_SLOTS-1:0] flushed;

  always @(*) begin
    cleared = {BMCD_SLOTS{1'b0}};
    flushed = {BMCD_SLOTS{1'b0}};
    if (lane0_clear) begin
      cleared[{1'b0, lane0_clear_slot}] = 1'b1;
    end
    if (lane1_clear) begin
      cleared[{1'b1, lane1_clear_slot}] = 1'b1;
    end
    if (lane0_flush_done) begin
      flushed[{1'b0, lane0_clear_slot}] = 1'b1;
    end
    if (lane1_flush_done) begin
      flushed[{1'b1, lane1_clear_slot}] = 1'b1;
    end
  end

  wire owed_change = frame_relock | lane0_clear | lane1_clear | lane0_flush_done | lane1_flush_done;
  wire owed_clk;

  bmcd_clock_gate owed_gate (
      .clk        (clk),
      .enable     (~rst_n | owed_change),
      .test_enable(1'b0),
      .gated_clk  (owed_clk)
  );

  always @(posedge owed_clk) begin
    if (!rst_n) begin
      owed_reg <= {BMCD_SLOTS{1'b0}};
    end else begin
      owed_reg <= (owed_reg | (pending & {BMCD_SLOTS{frame_relock}})) & ~cleared & ~flushed;
    end
  end

  // Take an entry, a descriptor at its store first
  wire store = write & ~write_erase;
  wire replaced = store & pending[write_slot];
  reg [KIND_W-1:0] kind0;

  always @(*) begin
    if (write) begin
      kind0 = write_erase ? KIND_ERASED : (replaced ? KIND_REPLACED : KIND_NONE);
    end else begin
      kind0 = check ? KIND_EXPIRY : KIND_NONE;
    end
  end

  wire [BMCD_SLOT_W-1:0] slot0 = write ? write_slot : check_slot;

  // Keep a copy of every stored descriptor for its erasure
  bmcd_ram_1r1w #(
      .DEPTH     (BMCD_SLOTS),
      .WIDTH     (BMCD_DESC_W),
      .OUTPUT_REG(1)
  ) shadow_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (replaced | check),
      .read_address (slot0),
      .read_data    (shadow_desc),
      .write_enable (store),
      .write_address(write_slot),
      .write_data   (write_desc)
  );

  // Carry the entries while the old descriptor is read
  wire entry_clk;

  bmcd_clock_gate entry_gate (
      .clk(clk),
      .enable     (~rst_n | (kind0 != KIND_NONE) | (kind1_reg != KIND_NONE) | (kind2_reg != KIND_NONE) |
                   (kind3_reg != KIND_NONE)),
      .test_enable(1'b0),
      .gated_clk(entry_clk)
  );

  always @(posedge entry_clk) begin
    if (!rst_n) begin
      kind1_reg <= KIND_NONE;
      kind2_reg <= KIND_NONE;
      kind3_reg <= KIND_NONE;
    end else begin
      kind1_reg <= kind0;
      kind2_reg <= kind1_reg;
      kind3_reg <= kind2_reg;
    end
  end

  // A replaced entry is void once its lane takes the old descriptor, and an
  // expiry once the slot is stored or read for a block, or a unit arrives and
  // notes the slot afresh.
  wire clear0 = lane_hit(write_slot, lane0_clear, lane0_clear_slot, lane1_clear, lane1_clear_slot);
  wire clear1 = lane_hit(slot1_reg, lane0_clear, lane0_clear_slot, lane1_clear, lane1_clear_slot);
  wire clear2 = lane_hit(slot2_reg, lane0_clear, lane0_clear_slot, lane1_clear, lane1_clear_slot);
  wire taken1 = unit_start | (store & (write_slot == slot1_reg)) | lane_hit(
      slot1_reg, lane0_read, lane0_slot, lane1_read, lane1_slot
  );
  wire taken2 = unit_start | (store & (write_slot == slot2_reg)) | lane_hit(
      slot2_reg, lane0_read, lane0_slot, lane1_read, lane1_slot
  );
  wire taken3 = unit_start | (store & (write_slot == slot3_reg)) | lane_hit(
      slot3_reg, lane0_read, lane0_slot, lane1_read, lane1_slot
  );

  always @(posedge entry_clk) begin
    slot1_reg <= slot0;
    slot2_reg <= slot1_reg;
    slot3_reg <= slot2_reg;
    hit1_reg <= (kind0 == KIND_REPLACED) & clear0;
    hit2_reg <= hit1_reg | ((kind1_reg == KIND_REPLACED) ? clear1 : taken1);
    hit3_reg <= hit2_reg | ((kind2_reg == KIND_REPLACED) ? clear2 : taken2);
    due3_reg <= not_before(
        tag_frame_reg,
        tag_unit_reg,
        shadow_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
        shadow_desc[BMCD_DESC_START_LSB+3+:POST_UNIT_W]
    );
  end

  always @(posedge entry_clk) begin
    if (kind0 == KIND_ERASED) begin
      desc1_reg <= write_desc;
    end
    if (kind1_reg == KIND_ERASED) begin
      desc2_reg <= desc1_reg;
    end
    if (kind2_reg != KIND_NONE) begin
      desc3_reg <= (kind2_reg == KIND_ERASED) ? desc2_reg : shadow_desc;
    end
  end

  // Decide and queue
  reg push;

  always @(*) begin
    case (kind3_reg)
      KIND_ERASED: push = 1'b1;
      KIND_REPLACED: push = ~hit3_reg;
      KIND_EXPIRY:
      push = due3_reg & ~hit3_reg & ~taken3 & pending[slot3_reg] & ~owed_reg[slot3_reg];
      default: push = 1'b0;
    endcase
  end

  reg  [BMCD_DESC_W-1:0] erased_desc;
  wire [BMCD_RATE_W-1:0] coded_rate = desc3_reg[BMCD_DESC_RATE_LSB+:BMCD_RATE_W];

  always @(*) begin
    erased_desc = desc3_reg;
    erased_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
  end

  assign expire = push & (kind3_reg == KIND_EXPIRY);
  assign expire_slot = slot3_reg;
  assign lane0_erase = push & ~slot3_reg[LANE_BIT];
  assign lane1_erase = push & slot3_reg[LANE_BIT];
  assign erase_record = {(coded_rate == 2'd3) ? BMCD_RATE_1024 : coded_rate, erased_desc};

endmodule
