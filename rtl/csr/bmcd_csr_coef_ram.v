// Coefficient memory

module bmcd_csr_coef_ram (
    input  wire         clk,
    input  wire         rst_n,
    output wire         sweep_busy,
    input  wire         coef_req,
    input  wire [  4:0] coef_branch,
    output reg  [255:0] coef_row,
    output reg          coef_error,
    input  wire         apb_req,
    input  wire         apb_write,
    input  wire [  8:0] apb_index,
    input  wire [ 15:0] apb_wdata,
    input  wire [  1:0] apb_flip,
    output reg          apb_done,
    output reg  [ 15:0] apb_rdata,
    output reg          apb_double,
    input  wire         scrub_tick,
    output reg          scrub_wrap,
    output reg          read_single,
    output reg          read_double,
    output reg  [  4:0] error_row,
    output reg  [  1:0] error_codeword
);

  localparam integer WORDS = 4;
  localparam integer WORD_DATA_W = 64;
  localparam integer WORD_W = 72;
  localparam integer ROW_W = WORDS * WORD_W;
  localparam integer ROWS = 32;
  localparam integer TAPS = 16;
  localparam integer DATA_MACRO = 5;

  localparam [2:0] OWNER_NONE = 3'd0;
  localparam [2:0] OWNER_UNIT = 3'd1;
  localparam [2:0] OWNER_APB = 3'd2;
  localparam [2:0] OWNER_SCRUB = 3'd3;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_READ = 2'd1;
  localparam [1:0] APB_WRITE = 2'd2;
  localparam [1:0] APB_FINISH = 2'd3;

  reg                  sweep_reg;
  reg  [          4:0] sweep_row_reg;
  reg  [          1:0] apb_state_reg;
  reg  [    ROW_W-1:0] apb_row_reg;
  reg                  scrub_pending_reg;
  reg  [          4:0] scrub_row_reg;
  reg                  repair_pending_reg;
  reg  [          4:0] repair_row_reg;
  reg  [    ROW_W-1:0] repair_data_reg;
  reg  [          2:0] owner_reg          [0:1];
  reg  [          4:0] row_reg            [0:1];
  reg                  mask_reg           [0:1];
  reg                  overtaken_reg;
  reg                  merge_reg;
  reg  [ROWS*TAPS-1:0] unwritten_reg;
  reg                  held_reg           [0:1];

  wire [          4:0] apb_row;
  wire [          3:0] apb_lane;
  wire [          1:0] apb_word;
  wire                 grant_sweep;
  wire                 grant_unit;
  wire                 grant_apb;
  wire                 grant_repair;
  wire                 grant_scrub;
  wire                 ram_enable;
  wire                 ram_write;
  wire [          4:0] ram_address;
  wire [    ROW_W-1:0] ram_write_data;
  wire [    ROW_W-1:0] ram_read_data;
  wire [ WORDS*64-1:0] write_data_bits;
  wire [  WORDS*8-1:0] write_check_bits;
  wire [ WORDS*64-1:0] read_data_bits;
  wire [  WORDS*8-1:0] read_check_bits;
  wire [ WORDS*64-1:0] corrected;
  wire [    WORDS-1:0] single_error;
  wire [    WORDS-1:0] double_error;
  wire [    ROW_W-1:0] reencoded;
  wire [    ROW_W-1:0] patched_row;
  wire                 apb_commit;
  wire                 row_unwritten;
  wire                 upkeep_enable;
  wire                 upkeep_clk;
  genvar word;

  // Place of coefficient n in the rows
  assign apb_row = apb_index[5] ? ~apb_index[4:0] : apb_index[4:0];
  assign apb_lane = apb_index[5] ? {1'b1, ~apb_index[8:6]} : {1'b0, apb_index[8:6]};
  assign apb_word = apb_lane[3:2];

  // Arbitration, pfb first
  assign grant_unit = coef_req & ~sweep_reg;
  assign grant_sweep = sweep_reg & ~coef_req;
  assign grant_apb = ~sweep_reg & ~coef_req &
      ((apb_state_reg == APB_IDLE & apb_req) | (apb_state_reg == APB_WRITE));
  assign grant_repair = repair_pending_reg & ~sweep_reg & ~coef_req & ~grant_apb;
  assign grant_scrub = scrub_pending_reg & ~repair_pending_reg & ~sweep_reg & ~coef_req & ~grant_apb;

  assign ram_enable = grant_unit | grant_sweep | grant_apb | grant_repair | grant_scrub;
  assign ram_write = grant_sweep | (grant_apb & (apb_state_reg == APB_WRITE)) | grant_repair;
  assign ram_address = grant_unit ? coef_branch : grant_sweep ? sweep_row_reg :
      grant_apb ? apb_row : grant_repair ? repair_row_reg : scrub_row_reg;
  assign ram_write_data = grant_sweep ? {ROW_W{1'b0}} : grant_repair ? repair_data_reg : apb_row_reg;

  // Split each row into data and check bits
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_split
      assign write_data_bits[word*WORD_DATA_W+:WORD_DATA_W] = ram_write_data[word*WORD_W+:WORD_DATA_W];
      assign write_check_bits[word*8+:8] = ram_write_data[word*WORD_W+WORD_DATA_W+:8];
      assign ram_read_data[word*WORD_W+:WORD_W] = {
        read_check_bits[word*8+:8], read_data_bits[word*WORD_DATA_W+:WORD_DATA_W]
      };
    end
  endgenerate

  // Data words in one wide macro, check bits in flops
  // A fakeram draws the same clock energy per access whatever its size, so
  // the row is read through one 256-bit macro rather than seven narrow ones,
  // and its 1,024 check bits are too few for a macro of their own.
  bmcd_ram_sp #(
      .DEPTH     (ROWS),
      .WIDTH     (WORDS * WORD_DATA_W),
      .OUTPUT_REG(1),
      .MACRO     (DATA_MACRO)
  ) data_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(write_data_bits),
      .read_data (read_data_bits)
  );

  bmcd_ram_sp #(
      .DEPTH     (ROWS),
      .WIDTH     (WORDS * 8),
      .OUTPUT_REG(1)
  ) check_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(write_check_bits),
      .read_data (read_check_bits)
  );

  // Decode and re-encode each codeword
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [1:0] WORD_INDEX = word;
      wire [WORD_DATA_W-1:0] raw = ram_read_data[word*WORD_W+:WORD_DATA_W];
      wire [            7:0] check = ram_read_data[word*WORD_W+WORD_DATA_W+:8];
      wire [WORD_DATA_W-1:0] fixed;
      wire [WORD_DATA_W-1:0] base;
      wire [WORD_DATA_W-1:0] replaced;
      wire [WORD_DATA_W-1:0] flipped;
      wire [            7:0] fixed_check;
      wire [            7:0] replaced_check;
      wire                   target;

      bmcd_secded_dec #(
          .DATA_W(WORD_DATA_W)
      ) decoder (
          .data          (raw),
          .check         (check),
          .corrected_data(fixed),
          .single_error  (single_error[word]),
          .double_error  (double_error[word])
      );

      assign corrected[word*64+:64] = fixed;

      // Repair a single error in place
      bmcd_secded_enc #(
          .DATA_W(WORD_DATA_W)
      ) repair_encoder (
          .data (fixed),
          .check(fixed_check)
      );

      assign reencoded[word*WORD_W+:WORD_W] = single_error[word] ? {fixed_check, fixed} :
          ram_read_data[word*WORD_W+:WORD_W];

      // Replace one coefficient for a write. An uncorrectable codeword is taken as zero, as the
      // row port reads it, so its corrupted bits never get valid check bits.
      assign target = apb_word == WORD_INDEX;
      assign base = double_error[word] ? {WORD_DATA_W{1'b0}} : fixed;
      assign replaced = (base & ~({48'd0, 16'hFFFF} << {apb_lane[1:0], 4'd0})) |
          ({48'd0, apb_wdata} << {apb_lane[1:0], 4'd0});
      assign flipped = replaced ^ {62'd0, apb_flip};

      bmcd_secded_enc #(
          .DATA_W(WORD_DATA_W)
      ) write_encoder (
          .data (replaced),
          .check(replaced_check)
      );

      assign patched_row[word*WORD_W+:WORD_W] = target ? {replaced_check, flipped} :
          ram_read_data[word*WORD_W+:WORD_W];
    end
  endgenerate

  // Sweep after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= 1'b1;
      sweep_row_reg <= 5'd0;
    end else if (grant_sweep) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (&sweep_row_reg) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  assign sweep_busy = sweep_reg;

  // Read pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg[0] <= OWNER_NONE;
      owner_reg[1] <= OWNER_NONE;
      row_reg[0] <= 5'd0;
      row_reg[1] <= 5'd0;
      mask_reg[0] <= 1'b0;
      mask_reg[1] <= 1'b0;
      overtaken_reg <= 1'b0;
      held_reg[0] <= 1'b0;
      held_reg[1] <= 1'b0;
    end else begin
      owner_reg[0] <= (grant_unit | (coef_req & sweep_reg)) ? OWNER_UNIT :
          (grant_apb & (apb_state_reg == APB_IDLE)) ? OWNER_APB :
          grant_scrub ? OWNER_SCRUB : OWNER_NONE;
      row_reg[0] <= ram_address;
      mask_reg[0] <= coef_req & sweep_reg;
      held_reg[0] <= grant_unit & row_unwritten;
      owner_reg[1] <= owner_reg[0];
      row_reg[1] <= row_reg[0];
      mask_reg[1] <= mask_reg[0];
      held_reg[1] <= held_reg[0];
      overtaken_reg <= ram_write;
    end
  end

  // Row port, zeroing uncorrectable codewords
  integer lane;
  always @(posedge clk) begin
    if (!rst_n) begin
      coef_row   <= 256'd0;
      coef_error <= 1'b0;
    end else if (owner_reg[1] == OWNER_UNIT) begin
      for (lane = 0; lane < WORDS; lane = lane + 1) begin
        coef_row[lane*64+:64] <= (mask_reg[1] | double_error[lane]) ? 64'd0 : corrected[lane*64+:64];
      end
      coef_error <= ~mask_reg[1] & ((|double_error) | held_reg[1]);
    end
  end

  // Clock the APB, merge and repair state only while they work
  assign upkeep_enable = ~rst_n | grant_apb | (apb_state_reg != APB_IDLE) | scrub_tick |
      scrub_pending_reg | scrub_wrap | repair_pending_reg | (owner_reg[1] == OWNER_SCRUB);

  bmcd_clock_gate upkeep_gate (
      .clk        (clk),
      .enable     (upkeep_enable),
      .test_enable(1'b0),
      .gated_clk  (upkeep_clk)
  );

  // APB read and read-modify-write
  always @(posedge upkeep_clk) begin
    if (!rst_n) begin
      apb_state_reg <= APB_IDLE;
      apb_row_reg <= {ROW_W{1'b0}};
      apb_done <= 1'b0;
      apb_rdata <= 16'd0;
      apb_double <= 1'b0;
      merge_reg <= 1'b0;
    end else begin
      apb_done <= 1'b0;
      case (apb_state_reg)
        APB_IDLE: begin
          if (grant_apb) begin
            apb_state_reg <= APB_READ;
          end
        end
        APB_READ: begin
          if (owner_reg[1] == OWNER_APB) begin
            apb_row_reg <= patched_row;
            apb_rdata   <= corrected[{apb_lane, 4'd0}+:16];
            apb_double  <= double_error[apb_word];
            merge_reg   <= double_error[apb_word];
            if (apb_write) begin
              apb_state_reg <= APB_WRITE;
            end else begin
              apb_state_reg <= APB_FINISH;
              apb_done <= 1'b1;
            end
          end
        end
        APB_WRITE: begin
          if (grant_apb) begin
            apb_state_reg <= APB_FINISH;
            apb_done <= 1'b1;
            apb_double <= 1'b0;
          end
        end
        default: begin
          apb_state_reg <= APB_IDLE;
        end
      endcase
    end
  end

  // Coefficients still to be rewritten after a merge into zeros
  // The flag is sampled with the unit read's grant, so it changes for the
  // same reads as the row contents do.
  assign apb_commit = grant_apb & (apb_state_reg == APB_WRITE);
  assign row_unwritten = |unwritten_reg[{coef_branch, 4'd0}+:TAPS];

  always @(posedge upkeep_clk) begin
    if (!rst_n) begin
      unwritten_reg <= {(ROWS * TAPS) {1'b0}};
    end else if (apb_commit) begin
      if (merge_reg) begin
        unwritten_reg[{apb_row, apb_word, 2'b00}+:4] <= ~(4'b0001 << apb_lane[1:0]);
      end else begin
        unwritten_reg[{apb_row, apb_lane}] <= 1'b0;
      end
    end
  end

  // Scrub and repair
  // A repair is dropped when any write reaches the memory after the scrub
  // read, the writes made while the read is still in the pipeline included.
  always @(posedge upkeep_clk) begin
    if (!rst_n) begin
      scrub_pending_reg <= 1'b0;
      scrub_row_reg <= 5'd0;
      scrub_wrap <= 1'b0;
      repair_pending_reg <= 1'b0;
      repair_row_reg <= 5'd0;
      repair_data_reg <= {ROW_W{1'b0}};
    end else begin
      scrub_wrap <= 1'b0;
      if (scrub_tick) begin
        scrub_pending_reg <= 1'b1;
      end else if (grant_scrub) begin
        scrub_pending_reg <= 1'b0;
      end
      if (grant_scrub) begin
        scrub_row_reg <= scrub_row_reg + 1'b1;
        scrub_wrap <= &scrub_row_reg;
      end
      if (owner_reg[1] == OWNER_SCRUB && |single_error && !overtaken_reg && !ram_write) begin
        repair_pending_reg <= 1'b1;
        repair_row_reg <= row_reg[1];
        repair_data_reg <= reencoded;
      end else if (ram_write) begin
        repair_pending_reg <= 1'b0;
      end
    end
  end

  // Error events and capture
  always @(posedge clk) begin
    if (!rst_n) begin
      read_single <= 1'b0;
      read_double <= 1'b0;
      error_row <= 5'd0;
      error_codeword <= 2'd0;
    end else begin
      read_single <= (owner_reg[1] != OWNER_NONE) & ~mask_reg[1] & (|single_error);
      read_double <= (owner_reg[1] != OWNER_NONE) & ~mask_reg[1] & (|double_error);
      if ((owner_reg[1] != OWNER_NONE) & ~mask_reg[1] & (|double_error)) begin
        error_row <= row_reg[1];
        error_codeword <= double_error[0] ? 2'd0 : double_error[1] ? 2'd1 : double_error[2] ? 2'd2 : 2'd3;
      end
    end
  end

endmodule
