// Polyphase sample buffer

module bmcd_pfb_buffer (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         write_valid,
    input  wire [ 23:0] write_data,
    output wire [  4:0] write_bank,
    output wire [  5:0] write_address,
    input  wire         address_valid,
    input  wire [  4:0] address_row,
    input  wire [  4:0] newest_bank,
    input  wire [  5:0] newest_address,
    input  wire [ 10:0] fill,
    input  wire         read_valid,
    output wire [383:0] taps_forward,
    output wire [383:0] taps_reverse
);

  `include "bmcd_defs.vh"

  localparam integer SAMPLE_W = 2 * BMCD_IN_W;
  localparam integer TAPS = BMCD_BRANCH_TAPS;
  localparam integer BANKS = TAPS + 1;
  localparam integer BANK_W = 5;
  localparam integer ADDRESS_W = BMCD_PHASE_W;
  localparam integer TAP_W = 4;
  localparam [BANK_W-1:0] BANK_COUNT = BANKS[BANK_W-1:0];
  localparam [BANK_W-1:0] LAST_BANK = BANK_COUNT - 1'b1;
  localparam [ADDRESS_W-1:0] LAST_ADDRESS = {ADDRESS_W{1'b1}};
  localparam integer WORDS = BMCD_BRANCHES;
  localparam [WORDS-1:0] WORD_ONE = {{(WORDS - 1) {1'b0}}, 1'b1};
  localparam [BANKS-1:0] BANK_ONE = {{(BANKS - 1) {1'b0}}, 1'b1};

  reg  [        BANK_W-1:0] write_bank_reg;
  reg  [     ADDRESS_W-1:0] write_address_reg;
  wire [         BANKS-1:0] bank_select;
  reg  [         BANKS-1:0] bank_pending_reg;

  reg  [         WORDS-1:0] select_forward_reg;
  reg  [         WORDS-1:0] select_reverse_reg;
  reg  [         BANKS-1:0] base_forward_reg;
  reg  [         BANKS-1:0] base_reverse_reg;
  reg  [          TAPS-1:0] mask_forward_reg;
  reg  [          TAPS-1:0] mask_reverse_reg;

  wire [     ADDRESS_W-1:0] branch_forward;
  wire [     ADDRESS_W-1:0] branch_reverse;
  wire                      borrow_forward;
  wire                      borrow_reverse;
  wire [        BANK_W-1:0] base_forward;
  wire [        BANK_W-1:0] base_reverse;
  wire [          TAPS-1:0] mask_forward;
  wire [          TAPS-1:0] mask_reverse;
  wire                      address_clk;

  reg  [         BANKS-1:0] bank_used_forward;
  reg  [         BANKS-1:0] bank_used_reverse;
  wire [BANKS*SAMPLE_W-1:0] bank_data_forward;
  wire [BANKS*SAMPLE_W-1:0] bank_data_reverse;
  wire [ TAPS*SAMPLE_W-1:0] taps_forward_next;
  wire [ TAPS*SAMPLE_W-1:0] taps_reverse_next;
  reg  [ TAPS*SAMPLE_W-1:0] taps_forward_reg;
  reg  [ TAPS*SAMPLE_W-1:0] taps_reverse_reg;
  wire                      taps_clk;

  genvar bank;
  genvar tap;

  // Advance the write pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      write_bank_reg    <= {BANK_W{1'b0}};
      write_address_reg <= {ADDRESS_W{1'b0}};
    end else if (write_valid) begin
      write_address_reg <= write_address_reg + 1'b1;
      if (write_address_reg == LAST_ADDRESS) begin
        write_bank_reg <= (write_bank_reg == LAST_BANK) ? {BANK_W{1'b0}} : write_bank_reg + 1'b1;
      end
    end
  end

  assign write_bank = write_bank_reg;
  assign write_address = write_address_reg;

  // Mark the bank that takes the sample
  // The word is written one cycle after its sample arrives. A tick first
  // reads the banks five cycles after its newest sample, so no bypass is
  // needed.
  wire pending_clk;

  bmcd_clock_gate pending_gate (
      .clk        (clk),
      .enable     (~rst_n | (bank_select != bank_pending_reg)),
      .test_enable(1'b0),
      .gated_clk  (pending_clk)
  );

  always @(posedge pending_clk) begin
    if (!rst_n) begin
      bank_pending_reg <= {BANKS{1'b0}};
    end else begin
      bank_pending_reg <= bank_select;
    end
  end

  // Locate tap 0 of branches p and 63 - p
  assign branch_forward = {1'b0, address_row};
  assign branch_reverse = {1'b1, ~address_row};
  assign borrow_forward = newest_address < branch_forward;
  assign borrow_reverse = newest_address < branch_reverse;
  assign base_forward = (borrow_forward && newest_bank == 0) ? LAST_BANK : newest_bank - borrow_forward;
  assign base_reverse = (borrow_reverse && newest_bank == 0) ? LAST_BANK : newest_bank - borrow_reverse;

  // Zero the taps older than reset
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_mask
      localparam [TAP_W-1:0] TAP_INDEX = tap;
      assign mask_forward[tap] = {1'b0, TAP_INDEX, branch_forward} < fill;
      assign mask_reverse[tap] = {1'b0, TAP_INDEX, branch_reverse} < fill;
    end
  endgenerate

  // Register the read addresses, decoded to one-hot
  bmcd_clock_gate address_gate (
      .clk        (clk),
      .enable     (address_valid),
      .test_enable(1'b0),
      .gated_clk  (address_clk)
  );

  always @(posedge address_clk) begin
    select_forward_reg <= WORD_ONE << (newest_address - branch_forward);
    select_reverse_reg <= WORD_ONE << (newest_address - branch_reverse);
    base_forward_reg   <= BANK_ONE << base_forward;
    base_reverse_reg   <= BANK_ONE << base_reverse;
    mask_forward_reg   <= mask_forward;
    mask_reverse_reg   <= mask_reverse;
  end

  // Find the banks that hold an unmasked tap
  // A bank that serves no tap, or only a tap older than reset, gets an
  // all-zero select. It then reads zero and its read logic holds, which also
  // applies the zero history of the fill mask.
  integer used_bank;
  integer used_tap;

  always @(*) begin
    bank_used_forward = {BANKS{1'b0}};
    bank_used_reverse = {BANKS{1'b0}};
    for (used_bank = 0; used_bank < BANKS; used_bank = used_bank + 1) begin
      for (used_tap = 0; used_tap < TAPS; used_tap = used_tap + 1) begin
        bank_used_forward[used_bank] = bank_used_forward[used_bank] |
            (base_forward_reg[(used_bank+used_tap)%BANKS] & mask_forward_reg[used_tap]);
        bank_used_reverse[used_bank] = bank_used_reverse[used_bank] |
            (base_reverse_reg[(used_bank+used_tap)%BANKS] & mask_reverse_reg[used_tap]);
      end
    end
  end

  // Banks
  // Each bank keeps its own copy of the sample and its word address, so the
  // input drives 17 registers instead of every word of the buffer.
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_INDEX = bank;
      wire                 bank_clk;
      reg  [ SAMPLE_W-1:0] bank_data_reg;
      reg  [ADDRESS_W-1:0] bank_address_reg;

      assign bank_select[bank] = write_valid && write_bank_reg == BANK_INDEX;

      bmcd_clock_gate write_gate (
          .clk        (clk),
          .enable     (bank_select[bank]),
          .test_enable(1'b0),
          .gated_clk  (bank_clk)
      );

      always @(posedge bank_clk) begin
        bank_data_reg    <= write_data;
        bank_address_reg <= write_address_reg;
      end

      bmcd_regfile_2r1w #(
          .DEPTH (BMCD_BRANCHES),
          .WIDTH (SAMPLE_W),
          .ADDR_W(ADDRESS_W)
      ) samples (
          .clk          (clk),
          .write_enable (bank_pending_reg[bank]),
          .write_address(bank_address_reg),
          .write_data   (bank_data_reg),
          .read_select_a(select_forward_reg & {WORDS{bank_used_forward[bank]}}),
          .read_data_a  (bank_data_forward[bank*SAMPLE_W+:SAMPLE_W]),
          .read_select_b(select_reverse_reg & {WORDS{bank_used_reverse[bank]}}),
          .read_data_b  (bank_data_reverse[bank*SAMPLE_W+:SAMPLE_W])
      );
    end
  endgenerate

  // Rotate the banks onto taps
  // Tap k of a branch sits k banks below its tap 0, modulo 17, so bank b
  // serves tap k when the one-hot base has bit (b + k) mod 17 set.
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      reg     [SAMPLE_W-1:0] pick_forward;
      reg     [SAMPLE_W-1:0] pick_reverse;
      integer                source;

      always @(*) begin
        pick_forward = {SAMPLE_W{1'b0}};
        pick_reverse = {SAMPLE_W{1'b0}};
        for (source = 0; source < BANKS; source = source + 1) begin
          pick_forward = pick_forward | (bank_data_forward[source*SAMPLE_W+:SAMPLE_W] &
              {SAMPLE_W{base_forward_reg[(source+tap)%BANKS]}});
          pick_reverse = pick_reverse | (bank_data_reverse[source*SAMPLE_W+:SAMPLE_W] &
              {SAMPLE_W{base_reverse_reg[(source+tap)%BANKS]}});
        end
      end

      assign taps_forward_next[tap*SAMPLE_W+:SAMPLE_W] = pick_forward;
      assign taps_reverse_next[tap*SAMPLE_W+:SAMPLE_W] = pick_reverse;
    end
  endgenerate

  // Register the taps
  bmcd_clock_gate taps_gate (
      .clk        (clk),
      .enable     (read_valid),
      .test_enable(1'b0),
      .gated_clk  (taps_clk)
  );

  always @(posedge taps_clk) begin
    taps_forward_reg <= taps_forward_next;
    taps_reverse_reg <= taps_reverse_next;
  end

  assign taps_forward = taps_forward_reg;
  assign taps_reverse = taps_reverse_reg;

endmodule
