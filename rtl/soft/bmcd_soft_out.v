// Soft-burst buffer and output

module bmcd_soft_out (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         record_push0,
    input  wire [136:0] record_data0,
    input  wire         record_push1,
    input  wire [136:0] record_data1,
    input  wire         word_push0,
    input  wire [ 13:0] word_address0,
    input  wire [ 63:0] word_data0,
    input  wire         word_push1,
    input  wire [ 13:0] word_address1,
    input  wire [ 63:0] word_data1,
    output wire         m_soft_tvalid,
    input  wire         m_soft_tready,
    output wire [ 63:0] m_soft_tdata,
    output wire         m_soft_tlast,
    output reg          release_valid,
    output reg  [  5:0] release_slot,
    output reg  [  8:0] release_pointer,
    output reg          record_done,
    output reg          record_done_plan_error
);

  `include "bmcd_defs.vh"

  localparam integer RECORD_W = BMCD_SOFT_RECORD_W;
  localparam integer QUEUE_DEPTH = 384;
  localparam integer QUEUE_ADDRESS_W = 9;
  localparam integer QUEUE_LAST_VALUE = QUEUE_DEPTH - 1;
  localparam [QUEUE_ADDRESS_W-1:0] QUEUE_LAST = QUEUE_LAST_VALUE[QUEUE_ADDRESS_W-1:0];
  localparam integer POINTER_W = BMCD_SOFT_POINTER_W;
  localparam integer ADDRESS_W = BMCD_SOFT_ADDRESS_W;
  localparam integer BANK_DEPTH = 1 << (ADDRESS_W - 1);
  localparam integer WORD_W = ADDRESS_W + 64;

  // Output beat fields
  localparam integer OUT_W = 1 + 1 + 1 + 6 + POINTER_W + 64;
  localparam integer OUT_PLAN_ERROR = OUT_W - 1;
  localparam integer OUT_LAST = OUT_W - 2;
  localparam integer OUT_LLR = OUT_W - 3;

  // Header fields kept in the queue
  localparam integer HEAD0_LOW_W = 47;
  localparam integer HEAD0_HIGH_LSB = 48;
  localparam integer HEAD0_HIGH_W = 12;
  localparam integer HEAD1_LOW_W = 28;
  localparam integer HEAD1_MARKED_LSB = 32;
  localparam integer HEAD1_MARKED_W = 9;
  localparam integer STORED_W = POINTER_W + HEAD1_MARKED_W + HEAD1_LOW_W + HEAD0_HIGH_W + HEAD0_LOW_W;
  localparam integer CAUSE_LSB = 44;

  // Drop the zero bits of both header beats
  function [STORED_W-1:0] pack_record;
    /* verilator lint_off UNUSEDSIGNAL */
    input [RECORD_W-1:0] record;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pack_record = {
        record[RECORD_W-1:128],
        record[64+HEAD1_MARKED_LSB+:HEAD1_MARKED_W],
        record[64+:HEAD1_LOW_W],
        record[HEAD0_HIGH_LSB+:HEAD0_HIGH_W],
        record[0+:HEAD0_LOW_W]
      };
    end
  endfunction

  function [RECORD_W-1:0] unpack_record;
    input [STORED_W-1:0] stored;
    begin
      unpack_record = {RECORD_W{1'b0}};
      unpack_record[0+:HEAD0_LOW_W] = stored[0+:HEAD0_LOW_W];
      unpack_record[HEAD0_HIGH_LSB+:HEAD0_HIGH_W] = stored[HEAD0_LOW_W+:HEAD0_HIGH_W];
      unpack_record[64+:HEAD1_LOW_W] = stored[HEAD0_LOW_W+HEAD0_HIGH_W+:HEAD1_LOW_W];
      unpack_record[64+HEAD1_MARKED_LSB+:HEAD1_MARKED_W] =
          stored[HEAD0_LOW_W+HEAD0_HIGH_W+HEAD1_LOW_W+:HEAD1_MARKED_W];
      unpack_record[RECORD_W-1:128] = stored[STORED_W-1-:POINTER_W];
    end
  endfunction

  // Write both lanes' records into the queue in one cycle
  // Both lanes can send an erase beat in every cycle for a whole issue, so the
  // queue takes two records per cycle. Even places sit in bank 0 and odd ones
  // in bank 1, so the two records of a cycle never meet on a bank.
  localparam integer BANK_ENTRIES = QUEUE_DEPTH / 2;
  localparam integer BANK_ADDRESS_W = QUEUE_ADDRESS_W - 1;

  reg                        stage0_valid_reg;
  reg                        stage1_valid_reg;
  reg  [       STORED_W-1:0] stage0_reg;
  reg  [       STORED_W-1:0] stage1_reg;
  reg  [QUEUE_ADDRESS_W-1:0] queue_write_reg;
  reg  [QUEUE_ADDRESS_W-1:0] queue_read_reg;
  reg  [                8:0] queue_count_reg;
  reg                        read_bank1_reg;
  reg                        read_bank2_reg;
  reg                        fetch1_reg;
  reg                        fetch2_reg;
  wire                       queue_pop;
  wire [       STORED_W-1:0] bank_stored                                [0:1];
  wire [       STORED_W-1:0] queue_stored = bank_stored[read_bank2_reg];
  wire [       RECORD_W-1:0] queue_read = unpack_record(queue_stored);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage0_valid_reg <= 1'b0;
      stage1_valid_reg <= 1'b0;
    end else begin
      stage0_valid_reg <= record_push0;
      stage1_valid_reg <= record_push1;
    end
  end

  // Clock each lane's staging register only for its record
  wire stage0_clk;
  wire stage1_clk;

  bmcd_clock_gate stage0_gate (
      .clk        (clk),
      .enable     (record_push0),
      .test_enable(1'b0),
      .gated_clk  (stage0_clk)
  );

  bmcd_clock_gate stage1_gate (
      .clk        (clk),
      .enable     (record_push1),
      .test_enable(1'b0),
      .gated_clk  (stage1_clk)
  );

  wire [STORED_W-1:0] stored0 = pack_record(record_data0);
  wire [STORED_W-1:0] stored1 = pack_record(record_data1);

  always @(posedge stage0_clk) begin
    stage0_reg <= stored0;
  end

  always @(posedge stage1_clk) begin
    stage1_reg <= stored1;
  end

  // Step a queue pointer, wrapping after the last place
  function [QUEUE_ADDRESS_W-1:0] queue_advance;
    input [QUEUE_ADDRESS_W-1:0] pointer;
    begin
      queue_advance = (pointer == QUEUE_LAST) ? {QUEUE_ADDRESS_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // Lane 0 takes the first free place when both lanes write
  wire [QUEUE_ADDRESS_W-1:0] second_place = queue_advance(queue_write_reg);
  wire [QUEUE_ADDRESS_W-1:0] lane1_place = stage0_valid_reg ? second_place : queue_write_reg;
  wire [1:0] stage_writes = {1'b0, stage0_valid_reg} + {1'b0, stage1_valid_reg};
  wire [BANK_ADDRESS_W-1:0] lane0_row = queue_write_reg[QUEUE_ADDRESS_W-1:1];
  wire [BANK_ADDRESS_W-1:0] lane1_row = lane1_place[QUEUE_ADDRESS_W-1:1];
  wire [BANK_ADDRESS_W-1:0] read_row = queue_read_reg[QUEUE_ADDRESS_W-1:1];

  genvar queue_bank;
  generate
    for (queue_bank = 0; queue_bank < 2; queue_bank = queue_bank + 1) begin : g_queue_bank
      localparam [0:0] BANK = queue_bank;
      wire lane0_here = stage0_valid_reg & (queue_write_reg[0] == BANK);
      wire lane1_here = stage1_valid_reg & (lane1_place[0] == BANK);

      bmcd_ram_1r1w #(
          .DEPTH(BANK_ENTRIES),
          .WIDTH(STORED_W)
      ) queue_ram (
          .clk(clk),
          .rst_n(rst_n),
          .read_enable(queue_pop & (queue_read_reg[0] == BANK)),
          .read_address(read_row),
          .read_data(bank_stored[queue_bank]),
          .write_enable(lane0_here | lane1_here),
          .write_address(lane0_here ? lane0_row : lane1_row),
          .write_data(lane0_here ? stage0_reg : stage1_reg)
      );
    end
  endgenerate

  // Clock the queue pointers only while records enter or are fetched
  wire queue_clk;

  bmcd_clock_gate queue_gate (
      .clk(clk),
      .enable(~rst_n | stage0_valid_reg | stage1_valid_reg | queue_pop | fetch1_reg),
      .test_enable(1'b0),
      .gated_clk(queue_clk)
  );

  always @(posedge queue_clk) begin
    if (!rst_n) begin
      queue_write_reg <= {QUEUE_ADDRESS_W{1'b0}};
      queue_read_reg  <= {QUEUE_ADDRESS_W{1'b0}};
      queue_count_reg <= 9'd0;
      read_bank1_reg  <= 1'b0;
      read_bank2_reg  <= 1'b0;
    end else begin
      if (stage_writes == 2'd2) begin
        queue_write_reg <= queue_advance(second_place);
      end else if (stage_writes == 2'd1) begin
        queue_write_reg <= second_place;
      end
      if (queue_pop) begin
        queue_read_reg <= queue_advance(queue_read_reg);
      end
      queue_count_reg <= queue_count_reg + {7'd0, stage_writes} - {8'd0, queue_pop};
      read_bank1_reg  <= queue_read_reg[0];
      read_bank2_reg  <= read_bank1_reg;
    end
  end

  // Words waiting for a free bank
  wire [   WORD_W-1:0] write_head;
  wire                 write_empty;
  wire [          3:0] write_count;
  wire                 drain_wanted;
  wire                 drain_read;
  wire [ADDRESS_W-1:0] drain_address;
  wire                 write_bank = write_head[64];
  wire                 bank_conflict = drain_wanted & (drain_address[0] == write_bank);
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 write_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  // A read wins a bank unless the write queue is half full. Both lanes can
  // write faster than every other cycle for a while when all slots close
  // together, and a read that always won would let the queue overflow.
  wire                 write_urgent = (write_count >= 4'd4);
  wire                 write_go = ~write_empty & (~bank_conflict | write_urgent);

  assign drain_read = drain_wanted & ~(write_go & (drain_address[0] == write_bank));

  wire write_clk;

  bmcd_clock_gate write_gate (
      .clk        (clk),
      .enable     (~rst_n | word_push0 | word_push1 | write_go),
      .test_enable(1'b0),
      .gated_clk  (write_clk)
  );

  bmcd_fifo2 #(
      .WIDTH(WORD_W),
      .DEPTH(8)
  ) write_fifo (
      .clk       (write_clk),
      .rst_n     (rst_n),
      .push0     (word_push0),
      .push0_data({word_address0, word_data0}),
      .push1     (word_push1),
      .push1_data({word_address1, word_data1}),
      .pop       (write_go),
      .head      (write_head),
      .empty     (write_empty),
      .count     (write_count),
      .overrun   (write_overrun)
  );

  // LLR buffer, even words of a slot in bank 0
  wire [63:0] bank_read[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_read_now = drain_read & (drain_address[0] == bank);
      wire bank_write_now = write_go & (write_bank == bank);

      bmcd_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(64)
      ) buffer_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (bank_read_now | bank_write_now),
          .write     (bank_write_now),
          .address   (bank_read_now ? drain_address[ADDRESS_W-1:1] : write_head[WORD_W-1:65]),
          .write_data(write_head[63:0]),
          .read_data (bank_read[bank])
      );
    end
  endgenerate

  // Drain records to the output
  localparam [2:0] DR_IDLE = 3'd0;
  localparam [2:0] DR_HEAD0 = 3'd3;
  localparam [2:0] DR_HEAD1 = 3'd4;
  localparam [2:0] DR_FLUSH = 3'd5;
  localparam [2:0] DR_WORDS = 3'd6;

  reg [2:0] drain_state_reg;
  reg [RECORD_W-1:0] record_reg;
  reg next_valid_reg;
  reg [RECORD_W-1:0] next_record_reg;
  reg [6:0] word_index_reg;
  reg [1:0] pipe_valid_reg;
  reg [1:0] pipe_last_reg;
  reg [1:0] pipe_bank_reg;
  reg [5:0] pipe_slot_reg[0:1];
  reg [POINTER_W-1:0] pipe_pointer_reg[0:1];
  wire [3:0] out_count;
  wire out_empty;
  reg out_push;
  reg [OUT_W-1:0] out_data;
  wire [OUT_W-1:0] out_head;
  wire [9:0] record_llrs = record_reg[64+27:64+18];
  wire [6:0] record_words = record_llrs[9:3] + {6'd0, record_llrs[2:0] != 3'd0};
  wire [5:0] record_slot = record_reg[5:0];
  wire record_plan_error = (record_reg[CAUSE_LSB+:BMCD_CAUSE_W] == BMCD_CAUSE_PLAN_ERROR);
  wire [POINTER_W-1:0] record_start = record_reg[RECORD_W-1:128];
  wire [POINTER_W-1:0] word_pointer = record_start + {{(POINTER_W - 7) {1'b0}}, word_index_reg};
  wire [3:0] out_pending = out_count + {3'd0, pipe_valid_reg[0]} + {3'd0, pipe_valid_reg[1]};
  wire last_word = (word_index_reg + 7'd1 == record_words);
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch the next record while the current one is sent
  // A record starts once no word read of the previous one can still land in
  // the output FIFO together with its header beats, so a header-only record
  // takes two cycles and the next record's fetch overlaps it.
  wire record_ready = next_valid_reg | fetch2_reg;
  wire header_only_end = (drain_state_reg == DR_HEAD1) & (record_words == 7'd0);
  wire idle_clear = (drain_state_reg == DR_IDLE) & ~pipe_valid_reg[0];
  wire record_begin = record_ready & (idle_clear | header_only_end) & (out_pending < 4'd5);
  assign queue_pop = (queue_count_reg != 9'd0) & ~fetch1_reg & ((~next_valid_reg & ~fetch2_reg) | record_begin);
  assign drain_wanted = (drain_state_reg == DR_WORDS) & (out_pending < 4'd6);
  assign drain_address = {record_slot, word_pointer[POINTER_W-2:0]};

  // Words reach the buffer after their record enters the queue, so a record
  // waits before its first read until the write queue has emptied once.
  wire drain_clk;

  bmcd_clock_gate drain_gate (
      .clk        (clk),
      .enable     (~rst_n | record_begin | (drain_state_reg != DR_IDLE) | (pipe_valid_reg != 2'd0)),
      .test_enable(1'b0),
      .gated_clk  (drain_clk)
  );

  always @(posedge drain_clk) begin
    if (!rst_n) begin
      drain_state_reg <= DR_IDLE;
      word_index_reg  <= 7'd0;
      pipe_valid_reg  <= 2'd0;
      pipe_last_reg   <= 2'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[0], drain_read};
      pipe_last_reg  <= {pipe_last_reg[0], drain_read & last_word};
      case (drain_state_reg)
        DR_IDLE: begin
          if (record_begin) begin
            drain_state_reg <= DR_HEAD0;
          end
        end
        DR_HEAD0: drain_state_reg <= DR_HEAD1;
        DR_HEAD1: begin
          word_index_reg <= 7'd0;
          if (record_words == 7'd0) begin
            drain_state_reg <= record_begin ? DR_HEAD0 : DR_IDLE;
          end else if (write_empty) begin
            drain_state_reg <= DR_WORDS;
          end else begin
            drain_state_reg <= DR_FLUSH;
          end
        end
        DR_FLUSH: begin
          if (write_empty) begin
            drain_state_reg <= DR_WORDS;
          end
        end
        default: begin
          if (drain_read) begin
            word_index_reg <= word_index_reg + 7'd1;
            if (last_word) begin
              drain_state_reg <= DR_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Clock the read pipeline only for word reads, and the records only when they move
  wire read_clk;
  wire record_clk;

  bmcd_clock_gate read_gate (
      .clk        (clk),
      .enable     (drain_read | pipe_valid_reg[0]),
      .test_enable(1'b0),
      .gated_clk  (read_clk)
  );

  bmcd_clock_gate record_gate (
      .clk        (clk),
      .enable     (record_begin | fetch2_reg),
      .test_enable(1'b0),
      .gated_clk  (record_clk)
  );

  always @(posedge read_clk) begin
    pipe_bank_reg       <= {pipe_bank_reg[0], drain_address[0]};
    pipe_slot_reg[0]    <= record_slot;
    pipe_slot_reg[1]    <= pipe_slot_reg[0];
    pipe_pointer_reg[0] <= word_pointer + 1'b1;
    pipe_pointer_reg[1] <= pipe_pointer_reg[0];
  end

  always @(posedge record_clk) begin
    if (record_begin) begin
      record_reg <= next_valid_reg ? next_record_reg : queue_read;
    end
    if (fetch2_reg & ~(record_begin & ~next_valid_reg)) begin
      next_record_reg <= queue_read;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch1_reg     <= 1'b0;
      fetch2_reg     <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      fetch1_reg <= queue_pop;
      fetch2_reg <= fetch1_reg;
      if (fetch2_reg & ~(record_begin & ~next_valid_reg)) begin
        next_valid_reg <= 1'b1;
      end else if (record_begin) begin
        next_valid_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    out_push = 1'b0;
    out_data = {OUT_W{1'b0}};
    if (pipe_valid_reg[1]) begin
      out_push = 1'b1;
      out_data = {
        1'b0,
        pipe_last_reg[1],
        1'b1,
        pipe_slot_reg[1],
        pipe_pointer_reg[1],
        bank_read[pipe_bank_reg[1]]
      };
    end else if (drain_state_reg == DR_HEAD0) begin
      out_push = 1'b1;
      out_data = {3'b000, {(6 + POINTER_W) {1'b0}}, record_reg[63:0]};
    end else if (drain_state_reg == DR_HEAD1) begin
      out_push = 1'b1;
      out_data = {
        record_plan_error, record_words == 7'd0, 1'b0, {(6 + POINTER_W) {1'b0}}, record_reg[127:64]
      };
    end
  end

  wire out_clk;

  bmcd_clock_gate out_gate (
      .clk        (clk),
      .enable     (~rst_n | out_push | (m_soft_tready & ~out_empty)),
      .test_enable(1'b0),
      .gated_clk  (out_clk)
  );

  bmcd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(8)
  ) out_fifo (
      .clk      (out_clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_data),
      .pop      (m_soft_tready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  // No transfer is offered while in reset
  assign m_soft_tvalid = rst_n & ~out_empty;
  assign m_soft_tdata  = out_head[63:0];
  assign m_soft_tlast  = m_soft_tvalid & out_head[OUT_LAST];

  // Release words and records as they leave
  wire transfer = m_soft_tvalid & m_soft_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid          <= 1'b0;
      record_done            <= 1'b0;
      record_done_plan_error <= 1'b0;
    end else begin
      release_valid          <= transfer & out_head[OUT_LLR];
      record_done            <= transfer & out_head[OUT_LAST];
      record_done_plan_error <= transfer & out_head[OUT_PLAN_ERROR];
    end
  end

  wire transfer_clk;

  bmcd_clock_gate transfer_gate (
      .clk        (clk),
      .enable     (transfer),
      .test_enable(1'b0),
      .gated_clk  (transfer_clk)
  );

  always @(posedge transfer_clk) begin
    release_slot    <= out_head[64+POINTER_W+:6];
    release_pointer <= out_head[64+:POINTER_W];
  end

endmodule
