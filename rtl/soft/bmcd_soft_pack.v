// Soft-burst packer lane

module bmcd_soft_pack #(
    parameter integer LANE_BIT = 5,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       7:0] cfg_esn0_threshold,
    input  wire [       8:0] cfg_sat_threshold,
    input  wire              s_valid,
    input  wire [       1:0] s_kind,
    input  wire [       5:0] s_slot,
    input  wire              s_eight,
    input  wire [      23:0] s_llr,
    input  wire [DESC_W-1:0] s_desc,
    input  wire [       7:0] s_esn0,
    input  wire [       8:0] s_marked,
    input  wire              s_coef_error,
    input  wire              release_valid,
    input  wire [       5:0] release_slot,
    input  wire [       8:0] release_pointer,
    output wire              record_request,
    output wire              record_plan_error,
    input  wire              record_accept,
    output reg               word_push,
    output reg  [      13:0] word_address,
    output reg  [      63:0] word_data,
    output reg               record_push,
    output reg  [     136:0] record_data,
    output reg  [       2:0] record_cause,
    output reg               dropped
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  localparam [1:0] KIND_SYMBOL = 2'd0;
  localparam [1:0] KIND_OPEN = 2'd1;
  localparam [1:0] KIND_CLOSE = 2'd2;
  localparam [1:0] KIND_ERASE = 2'd3;
  localparam integer POINTER_W = BMCD_SOFT_POINTER_W;
  localparam [POINTER_W-1:0] SLOT_WORDS = 1 << BMCD_SOFT_OFFSET_W;

  // Header fields kept from the open beat
  localparam integer F_RATE = 0;
  localparam integer F_MOD = 2;
  localparam integer F_LEN = 4;
  localparam integer F_TS = 13;
  localparam integer F_FRAME = 18;
  localparam integer F_TERMINAL = 26;
  localparam integer F_START = 38;
  localparam integer F_FLAGS = 56;
  localparam integer FIELDS_W = 60;

  // Slot context fields
  localparam integer C_WORD = 0;
  localparam integer C_FILL = 64;
  localparam integer C_OVERFLOW = 67;
  localparam integer C_WRITE = 68;
  localparam integer C_START = C_WRITE + POINTER_W;
  localparam integer C_FIELDS = C_START + POINTER_W;
  localparam integer C_OPEN = C_FIELDS + FIELDS_W;
  localparam integer CONTEXT_W = C_OPEN + 1;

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

  // Header fields of a descriptor, without type and slot
  /* verilator lint_off UNUSEDSIGNAL */
  function [FIELDS_W-1:0] descriptor_fields;
    input [BMCD_DESC_W-1:0] desc;
    begin
      descriptor_fields = {
        desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W],
        desc[BMCD_DESC_START_LSB+:BMCD_TICK_W],
        desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W],
        desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
        desc[BMCD_DESC_TS_LSB+:BMCD_TS_W],
        desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W],
        desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W],
        desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read the slot context and read pointer
  wire [            4:0] arrive_index = slot_index(s_slot);
  wire [  CONTEXT_W-1:0] context_read;
  wire [  POINTER_W-1:0] pointer_read;
  reg  [           31:0] context_valid_reg;
  reg  [           31:0] pointer_valid_reg;
  reg                    write_back;
  reg  [  CONTEXT_W-1:0] context_next;

  // Beat pipeline while the memories answer
  reg                    valid1_reg;
  reg                    valid2_reg;
  reg  [            1:0] kind1_reg;
  reg  [            1:0] kind2_reg;
  reg  [            5:0] slot1_reg;
  reg  [            5:0] slot2_reg;
  reg                    eight1_reg;
  reg                    eight2_reg;
  reg  [           23:0] llr1_reg;
  reg  [           23:0] llr2_reg;
  reg  [BMCD_DESC_W-1:0] desc1_reg;
  reg  [BMCD_DESC_W-1:0] desc2_reg;
  reg  [            7:0] esn01_reg;
  reg  [            7:0] esn02_reg;
  reg  [            8:0] marked1_reg;
  reg  [            8:0] marked2_reg;
  reg                    coef1_reg;
  reg                    coef2_reg;
  reg                    context_known1_reg;
  reg                    context_known2_reg;
  reg                    pointer_known1_reg;
  reg                    pointer_known2_reg;

  wire [            4:0] write_index = slot_index(slot2_reg);
  wire [            4:0] release_index = slot_index(release_slot);

  bmcd_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(CONTEXT_W)
  ) context_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (s_valid),
      .read_address (arrive_index),
      .read_data    (context_read),
      .write_enable (write_back),
      .write_address(write_index),
      .write_data   (context_next)
  );

  bmcd_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(POINTER_W)
  ) pointer_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (s_valid),
      .read_address (arrive_index),
      .read_data    (pointer_read),
      .write_enable (release_valid),
      .write_address(release_index),
      .write_data   (release_pointer)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  // Clock each beat stage only for the beat it takes
  wire arrive_clk;
  wire stage_clk;
  wire result_clk;

  bmcd_clock_gate arrive_gate (
      .clk        (clk),
      .enable     (s_valid),
      .test_enable(1'b0),
      .gated_clk  (arrive_clk)
  );

  bmcd_clock_gate stage_gate (
      .clk        (clk),
      .enable     (valid1_reg),
      .test_enable(1'b0),
      .gated_clk  (stage_clk)
  );

  bmcd_clock_gate result_gate (
      .clk        (clk),
      .enable     (valid2_reg),
      .test_enable(1'b0),
      .gated_clk  (result_clk)
  );

  always @(posedge arrive_clk) begin
    kind1_reg          <= s_kind;
    slot1_reg          <= s_slot;
    eight1_reg         <= s_eight;
    llr1_reg           <= s_llr;
    desc1_reg          <= s_desc;
    esn01_reg          <= s_esn0;
    marked1_reg        <= s_marked;
    coef1_reg          <= s_coef_error;
    context_known1_reg <= context_valid_reg[arrive_index];
    pointer_known1_reg <= pointer_valid_reg[arrive_index];
  end

  always @(posedge stage_clk) begin
    kind2_reg          <= kind1_reg;
    slot2_reg          <= slot1_reg;
    eight2_reg         <= eight1_reg;
    llr2_reg           <= llr1_reg;
    desc2_reg          <= desc1_reg;
    esn02_reg          <= esn01_reg;
    marked2_reg        <= marked1_reg;
    coef2_reg          <= coef1_reg;
    context_known2_reg <= context_known1_reg;
    pointer_known2_reg <= pointer_known1_reg;
  end

  // Last two context and pointer writes
  // The memories miss writes made while a read is in flight, so the newest
  // matching write of the last two takes the place of the read data.
  reg                  recent_valid_reg    [0:1];
  reg  [          5:0] recent_slot_reg     [0:1];
  reg  [CONTEXT_W-1:0] recent_context_reg  [0:1];
  reg                  released_valid_reg  [0:1];
  reg  [          5:0] released_slot_reg   [0:1];
  reg  [POINTER_W-1:0] released_pointer_reg[0:1];

  // Clock the forwarding registers only when a context or pointer is written
  wire                 context_clk;
  wire                 release_clk;

  bmcd_clock_gate context_gate (
      .clk        (clk),
      .enable     (~rst_n | write_back),
      .test_enable(1'b0),
      .gated_clk  (context_clk)
  );

  bmcd_clock_gate release_gate (
      .clk        (clk),
      .enable     (~rst_n | release_valid),
      .test_enable(1'b0),
      .gated_clk  (release_clk)
  );

  always @(posedge context_clk) begin
    if (!rst_n) begin
      recent_valid_reg[0] <= 1'b0;
      recent_valid_reg[1] <= 1'b0;
      context_valid_reg   <= 32'd0;
    end else begin
      recent_valid_reg[0] <= 1'b1;
      recent_valid_reg[1] <= recent_valid_reg[0];
      context_valid_reg[write_index] <= 1'b1;
    end
  end

  always @(posedge release_clk) begin
    if (!rst_n) begin
      released_valid_reg[0] <= 1'b0;
      released_valid_reg[1] <= 1'b0;
      pointer_valid_reg     <= 32'd0;
    end else begin
      released_valid_reg[0] <= 1'b1;
      released_valid_reg[1] <= released_valid_reg[0];
      pointer_valid_reg[release_index] <= 1'b1;
    end
  end

  always @(posedge context_clk) begin
    recent_slot_reg[0]    <= slot2_reg;
    recent_slot_reg[1]    <= recent_slot_reg[0];
    recent_context_reg[0] <= context_next;
    recent_context_reg[1] <= recent_context_reg[0];
  end

  always @(posedge release_clk) begin
    released_slot_reg[0]    <= release_slot;
    released_slot_reg[1]    <= released_slot_reg[0];
    released_pointer_reg[0] <= release_pointer;
    released_pointer_reg[1] <= released_pointer_reg[0];
  end

  reg [CONTEXT_W-1:0] slot_context;
  reg [POINTER_W-1:0] read_pointer;

  always @(*) begin
    if (recent_valid_reg[0] && recent_slot_reg[0] == slot2_reg) begin
      slot_context = recent_context_reg[0];
    end else if (recent_valid_reg[1] && recent_slot_reg[1] == slot2_reg) begin
      slot_context = recent_context_reg[1];
    end else if (context_known2_reg) begin
      slot_context = context_read;
    end else begin
      slot_context = {CONTEXT_W{1'b0}};
    end
    if (released_valid_reg[0] && released_slot_reg[0] == slot2_reg) begin
      read_pointer = released_pointer_reg[0];
    end else if (released_valid_reg[1] && released_slot_reg[1] == slot2_reg) begin
      read_pointer = released_pointer_reg[1];
    end else if (pointer_known2_reg) begin
      read_pointer = pointer_read;
    end else begin
      read_pointer = {POINTER_W{1'b0}};
    end
  end

  // Pack the LLRs of the beat
  wire [          63:0] word = slot_context[C_WORD+:64];
  wire [           2:0] fill = slot_context[C_FILL+:3];
  wire                  overflow = slot_context[C_OVERFLOW];
  wire [ POINTER_W-1:0] write_pointer = slot_context[C_WRITE+:POINTER_W];
  wire [ POINTER_W-1:0] start_pointer = slot_context[C_START+:POINTER_W];
  wire [  FIELDS_W-1:0] open_fields = slot_context[C_FIELDS+:FIELDS_W];

  wire                  symbol = (kind2_reg == KIND_SYMBOL);
  wire                  close = (kind2_reg == KIND_CLOSE);
  wire                  erase = (kind2_reg == KIND_ERASE);
  wire                  burst_open = slot_context[C_OPEN];
  wire [         127:0] combined = {64'd0, word} | ({104'd0, llr2_reg} << {fill, 3'b000});
  wire [           3:0] fill_sum = {1'b0, fill} + (eight2_reg ? 4'd3 : 4'd2);
  wire                  emit = symbol ? fill_sum[3] : (close & (fill != 3'd0));
  wire [ POINTER_W-1:0] occupied = write_pointer - read_pointer;
  wire                  room = (occupied != SLOT_WORDS);
  wire                  store = emit & room & ~overflow;
  wire                  overflow_after = overflow | (emit & ~room);
  wire [ POINTER_W-1:0] pointer_after = write_pointer + {{(POINTER_W - 1) {1'b0}}, store};

  // Cause of a closing or erased burst
  wire [  FIELDS_W-1:0] desc_fields = descriptor_fields(desc2_reg);
  wire [  FIELDS_W-1:0] fields = erase ? desc_fields : open_fields;
  wire                  same_frame = desc_fields[F_FRAME+:8] == open_fields[F_FRAME+:8];
  wire                  same_start = desc_fields[F_START+:18] == open_fields[F_START+:18];
  wire                  erase_open = erase & burst_open & same_frame & same_start;
  wire [BMCD_LEN_W-1:0] length = fields[F_LEN+:BMCD_LEN_W];
  wire                  eight_burst = (fields[F_MOD+:BMCD_MOD_W] == BMCD_MOD_8PSK);
  wire [           7:0] esn0 = erase ? 8'd0 : esn02_reg;
  wire [           8:0] marked = erase ? 9'd0 : marked2_reg;
  wire                  coef = ~erase & coef2_reg;
  reg  [           2:0] cause;

  always @(*) begin
    if (erase) begin
      if (desc2_reg[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR]) begin
        cause = BMCD_CAUSE_PLAN_ERROR;
      end else if (desc2_reg[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK]) begin
        cause = BMCD_CAUSE_RELOCK;
      end else begin
        cause = BMCD_CAUSE_PLAN_ERROR;
      end
    end else if (marked2_reg > cfg_sat_threshold) begin
      cause = BMCD_CAUSE_SATURATION;
    end else if (esn02_reg < cfg_esn0_threshold) begin
      cause = BMCD_CAUSE_NO_SIGNAL;
    end else if (overflow_after) begin
      cause = BMCD_CAUSE_OVERFLOW;
    end else begin
      cause = BMCD_CAUSE_NONE;
    end
  end

  // Header beats
  wire [BMCD_LEN_W-1:0] data_symbols = length - 9'd1;
  wire [9:0] llr_total = {data_symbols, 1'b0} + (eight_burst ? {1'b0, data_symbols} : 10'd0);
  wire [9:0] llr_count = (cause == BMCD_CAUSE_NONE) ? llr_total : 10'd0;
  wire [63:0] header0 = {
    4'd0,
    fields[F_FLAGS+:4] | {1'b0, coef, 2'b00},
    esn0,
    1'b0,
    cause,
    fields[F_TERMINAL+:12],
    fields[F_FRAME+:8],
    fields[F_TS+:5],
    fields[F_LEN+:9],
    fields[F_MOD+:2],
    fields[F_RATE+:2],
    slot2_reg
  };
  wire [63:0] header1 = {23'd0, marked, 4'd0, llr_count, fields[F_START+:18]};

  assign record_request = valid2_reg & (close | erase);
  assign record_plan_error = erase & (cause == BMCD_CAUSE_PLAN_ERROR);

  // Next slot context
  // A closed burst that leaves no LLRs gives its words back at once.
  wire keep_words = (cause == BMCD_CAUSE_NONE) & record_accept;

  // An erase beat of the open burst gives its words back and closes it.
  always @(*) begin
    write_back   = valid2_reg & (~erase | erase_open);
    context_next = slot_context;
    case (kind2_reg)
      KIND_OPEN: begin
        context_next[C_WORD+:64]         = 64'd0;
        context_next[C_FILL+:3]          = 3'd0;
        context_next[C_OVERFLOW]         = 1'b0;
        context_next[C_START+:POINTER_W] = write_pointer;
        context_next[C_FIELDS+:FIELDS_W] = desc_fields;
        context_next[C_OPEN]             = 1'b1;
      end
      KIND_SYMBOL: begin
        context_next[C_WORD+:64] = fill_sum[3] ? combined[127:64] : combined[63:0];
        context_next[C_FILL+:3] = fill_sum[2:0];
        context_next[C_OVERFLOW] = overflow_after;
        context_next[C_WRITE+:POINTER_W] = pointer_after;
      end
      default: begin
        context_next[C_WORD+:64]         = 64'd0;
        context_next[C_FILL+:3]          = 3'd0;
        context_next[C_OVERFLOW]         = 1'b0;
        context_next[C_WRITE+:POINTER_W] = keep_words ? pointer_after : start_pointer;
        context_next[C_OPEN]             = 1'b0;
      end
    endcase
  end

  // Register the word and the record
  always @(posedge clk) begin
    if (!rst_n) begin
      word_push   <= 1'b0;
      record_push <= 1'b0;
      dropped     <= 1'b0;
    end else begin
      word_push   <= valid2_reg & store & (symbol | keep_words);
      record_push <= record_request & record_accept;
      dropped     <= record_request & ~record_accept;
    end
  end

  always @(posedge result_clk) begin
    word_address <= {slot2_reg, write_pointer[POINTER_W-2:0]};
    word_data    <= symbol ? combined[63:0] : word;
    record_data  <= {start_pointer, header1, header0};
    record_cause <= cause;
  end

endmodule
