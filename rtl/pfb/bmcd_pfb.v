// Polyphase filter bank

module bmcd_pfb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire [ 23:0] s_data,
    input  wire         s_tick_last,
    input  wire [ 25:0] s_tick_tag,
    input  wire         s_tick_saturated,
    output wire         coef_req,
    output wire [  4:0] coef_branch,
    input  wire [255:0] coef_row,
    input  wire         coef_error,
    output wire         m_valid,
    output wire         m_first,
    output wire [ 35:0] m_data_a,
    output wire [ 35:0] m_data_b,
    output wire [ 25:0] m_tag,
    output wire         m_saturated,
    output wire         m_coef_error
);

  `include "bmcd_defs.vh"

  localparam integer SAMPLE_W = 2 * BMCD_IN_W;
  localparam integer POINT_W = 2 * BMCD_PFB_W;
  localparam integer TAPS_W = BMCD_BRANCH_TAPS * SAMPLE_W;
  localparam integer STEP_W = BMCD_COEF_ADDR_W;
  localparam integer STEPS = BMCD_COEF_ROWS;
  localparam [STEP_W-1:0] LAST_STEP = STEPS[STEP_W-1:0] - 1'b1;
  localparam integer INDEX_W = BMCD_PHASE_W;
  localparam integer BANK_W = 5;
  localparam integer FILL_W = 11;
  localparam integer FILL_LIMIT = BMCD_PROTO_TAPS;
  localparam [FILL_W-1:0] FILL_FULL = FILL_LIMIT[FILL_W-1:0];
  localparam integer SHIFT_W = 3;

  // Pipeline stages after the sequencer. Stage 0 presents the row request,
  // stage 2 forms the buffer addresses, stage READ_STAGE reads the taps and
  // takes the row, and stage WRITE_STAGE writes the reorder buffer.
  localparam integer READ_STAGE = BMCD_COEF_LATENCY;
  localparam integer WRITE_STAGE = READ_STAGE + 4;
  localparam integer ADDRESS_STAGE = READ_STAGE - 1;

  // Tick acceptance
  reg     [         FILL_W-1:0] fill_reg;
  reg                           tick_bank_reg;
  wire                          tick_accept;
  wire                          tick_bank;
  wire    [         FILL_W-1:0] tick_fill;
  wire    [         BANK_W-1:0] write_bank;
  wire    [        INDEX_W-1:0] write_address;

  // Tick records, one per tick bank
  reg     [     BMCD_TAG_W-1:0] record_tag_reg           [            0:1];
  reg                           record_saturated_reg     [            0:1];
  reg     [        SHIFT_W-1:0] record_shift_reg         [            0:1];
  reg     [         BANK_W-1:0] record_newest_bank_reg   [            0:1];
  reg     [        INDEX_W-1:0] record_newest_address_reg[            0:1];
  reg     [         FILL_W-1:0] record_fill_reg          [            0:1];
  reg     [                1:0] record_coef_error_reg;

  // Sequencer
  reg                           sequence_active_reg;
  reg     [         STEP_W-1:0] sequence_step_reg;
  reg                           sequence_bank_reg;
  wire    [        INDEX_W-1:0] shift;
  wire    [         STEP_W-1:0] first_row;
  wire    [         STEP_W-1:0] row;
  wire    [        INDEX_W-1:0] index_forward;
  wire    [        INDEX_W-1:0] index_reverse;

  // Step pipeline
  reg     [      WRITE_STAGE:0] stage_valid_reg;
  reg                           stage_bank_reg           [  0:WRITE_STAGE];
  reg     [         STEP_W-1:0] stage_step_reg           [   0:READ_STAGE];
  reg     [         STEP_W-1:0] stage_row_reg            [0:ADDRESS_STAGE];
  reg     [        INDEX_W-1:0] stage_index_forward_reg  [  0:WRITE_STAGE];
  reg     [        INDEX_W-1:0] stage_index_reverse_reg  [  0:WRITE_STAGE];
  wire                          address_bank;
  wire                          read_valid;
  wire                          read_bank;
  wire                          read_last;
  wire                          read_first;

  // Datapath
  wire    [         TAPS_W-1:0] taps_forward;
  wire    [         TAPS_W-1:0] taps_reverse;
  reg     [BMCD_COEF_ROW_W-1:0] coefs_reg;
  wire    [BMCD_COEF_ROW_W-1:0] coefs_reversed;
  wire                          coef_clk;
  wire    [        POINT_W-1:0] point_forward;
  wire    [        POINT_W-1:0] point_reverse;

  // Output
  reg                           output_active_reg;
  reg     [         STEP_W-1:0] output_cycle_reg;
  reg                           output_bank_reg;
  reg                           m_valid_reg;
  reg                           m_first_reg;
  reg     [        POINT_W-1:0] m_data_a_reg;
  reg     [        POINT_W-1:0] m_data_b_reg;
  reg     [     BMCD_TAG_W-1:0] m_tag_reg;
  reg                           m_saturated_reg;
  reg                           m_coef_error_reg;
  wire    [        POINT_W-1:0] read_point_low;
  wire    [        POINT_W-1:0] read_point_high;
  wire                          output_clk;
  wire                          mark_clk;
  wire                          output_first;

  integer                       stage;

  // Accept a tick once the previous one has issued its last row
  // A tick whose newest sample comes less than 32 samples after the previous
  // tick's cannot be scheduled and is dropped.
  assign tick_accept = s_valid && s_tick_last && (!sequence_active_reg || sequence_step_reg == LAST_STEP);
  assign tick_bank = ~tick_bank_reg;
  assign tick_fill = (fill_reg == FILL_FULL) ? FILL_FULL : fill_reg + 1'b1;

  // Count samples since reset up to one prototype length
  wire fill_clk;

  bmcd_clock_gate fill_gate (
      .clk        (clk),
      .enable     (~rst_n | (s_valid & (fill_reg != FILL_FULL))),
      .test_enable(1'b0),
      .gated_clk  (fill_clk)
  );

  always @(posedge fill_clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else begin
      fill_reg <= tick_fill;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_bank_reg <= 1'b0;
    end else if (tick_accept) begin
      tick_bank_reg <= tick_bank;
    end
  end

  // Record the tick
  // The shift state s_n = (40 n + 31) mod 64 is kept as its top three bits,
  // (5 n + 3) mod 8, because its low three bits are always ones.
  wire record_clk;

  bmcd_clock_gate record_gate (
      .clk        (clk),
      .enable     (tick_accept),
      .test_enable(1'b0),
      .gated_clk  (record_clk)
  );

  always @(posedge record_clk) begin
    record_tag_reg[tick_bank]            <= s_tick_tag;
    record_saturated_reg[tick_bank]      <= s_tick_saturated;
    record_shift_reg[tick_bank]          <= 3'd5 * s_tick_tag[BMCD_TAG_TICK_LSB+:SHIFT_W] + 3'd3;
    record_newest_bank_reg[tick_bank]    <= write_bank;
    record_newest_address_reg[tick_bank] <= write_address;
    record_fill_reg[tick_bank]           <= tick_fill;
  end

  // Step through the 32 rows
  // The step rests on the last row until the next tick, so the row and index
  // logic holds in the idle cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      sequence_active_reg <= 1'b0;
      sequence_step_reg   <= {STEP_W{1'b0}};
      sequence_bank_reg   <= 1'b0;
    end else if (tick_accept) begin
      sequence_active_reg <= 1'b1;
      sequence_step_reg   <= {STEP_W{1'b0}};
      sequence_bank_reg   <= tick_bank;
    end else if (sequence_active_reg) begin
      if (sequence_step_reg == LAST_STEP) begin
        sequence_active_reg <= 1'b0;
      end else begin
        sequence_step_reg <= sequence_step_reg + 1'b1;
      end
    end
  end

  // Pick the row of this step
  // Rows are taken in ascending order, so the coefficient operand changes
  // little from step to step. Starting at row (s_n + 8) mod 32 writes every
  // point into the reorder buffer at least two cycles before it is read.
  assign shift = {record_shift_reg[sequence_bank_reg], 3'b111};
  assign first_row = {shift[4:3] + 2'd1, 3'b111};
  assign row = first_row + sequence_step_reg;
  assign index_forward = shift - {1'b0, row};
  assign index_reverse = shift + {1'b0, row} + 1'b1;

  // Advance the step pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {(WRITE_STAGE + 1) {1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[WRITE_STAGE-1:0], sequence_active_reg};
    end
  end

  always @(posedge clk) begin
    if (sequence_active_reg) begin
      stage_bank_reg[0]          <= sequence_bank_reg;
      stage_step_reg[0]          <= sequence_step_reg;
      stage_row_reg[0]           <= row;
      stage_index_forward_reg[0] <= index_forward;
      stage_index_reverse_reg[0] <= index_reverse;
    end
    for (stage = 1; stage <= WRITE_STAGE; stage = stage + 1) begin
      if (stage_valid_reg[stage-1]) begin
        stage_bank_reg[stage]          <= stage_bank_reg[stage-1];
        stage_index_forward_reg[stage] <= stage_index_forward_reg[stage-1];
        stage_index_reverse_reg[stage] <= stage_index_reverse_reg[stage-1];
        if (stage <= READ_STAGE) begin
          stage_step_reg[stage] <= stage_step_reg[stage-1];
        end
        if (stage <= ADDRESS_STAGE) begin
          stage_row_reg[stage] <= stage_row_reg[stage-1];
        end
      end
    end
  end

  assign coef_req = stage_valid_reg[0];
  assign coef_branch = stage_row_reg[0];

  assign address_bank = stage_bank_reg[ADDRESS_STAGE];
  assign read_valid = stage_valid_reg[READ_STAGE];
  assign read_bank = stage_bank_reg[READ_STAGE];
  assign read_first = stage_step_reg[READ_STAGE] == {STEP_W{1'b0}};
  assign read_last = stage_step_reg[READ_STAGE] == LAST_STEP;

  // Sample buffer
  bmcd_pfb_buffer buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_valid   (s_valid),
      .write_data    (s_data),
      .write_bank    (write_bank),
      .write_address (write_address),
      .address_valid (stage_valid_reg[ADDRESS_STAGE]),
      .address_row   (stage_row_reg[ADDRESS_STAGE]),
      .newest_bank   (record_newest_bank_reg[address_bank]),
      .newest_address(record_newest_address_reg[address_bank]),
      .fill          (record_fill_reg[address_bank]),
      .read_valid    (read_valid),
      .taps_forward  (taps_forward),
      .taps_reverse  (taps_reverse)
  );

  // Take the returned row
  bmcd_clock_gate coef_gate (
      .clk        (clk),
      .enable     (read_valid),
      .test_enable(1'b0),
      .gated_clk  (coef_clk)
  );

  always @(posedge coef_clk) begin
    coefs_reg <= coef_row;
  end

  // Collect the row errors of each tick
  always @(posedge clk) begin
    if (!rst_n) begin
      record_coef_error_reg <= 2'b00;
    end else if (read_valid) begin
      record_coef_error_reg[read_bank] <= coef_error | (record_coef_error_reg[read_bank] & ~read_first);
    end
  end

  // Reverse the row for branch 63 - p
  genvar tap;
  generate
    for (tap = 0; tap < BMCD_BRANCH_TAPS; tap = tap + 1) begin : g_reverse
      assign coefs_reversed[tap*BMCD_COEF_W+:BMCD_COEF_W] =
          coefs_reg[(BMCD_BRANCH_TAPS-1-tap)*BMCD_COEF_W+:BMCD_COEF_W];
    end
  endgenerate

  // Branches p and 63 - p
  bmcd_pfb_branch branch_forward (
      .clk           (clk),
      .product_enable(stage_valid_reg[READ_STAGE+1]),
      .sum_enable    (stage_valid_reg[READ_STAGE+2]),
      .total_enable  (stage_valid_reg[READ_STAGE+3]),
      .taps          (taps_forward),
      .coefs         (coefs_reg),
      .point         (point_forward)
  );

  bmcd_pfb_branch branch_reverse (
      .clk           (clk),
      .product_enable(stage_valid_reg[READ_STAGE+1]),
      .sum_enable    (stage_valid_reg[READ_STAGE+2]),
      .total_enable  (stage_valid_reg[READ_STAGE+3]),
      .taps          (taps_reverse),
      .coefs         (coefs_reversed),
      .point         (point_reverse)
  );

  // Reorder into FFT input order
  bmcd_pfb_reorder reorder (
      .clk                (clk),
      .write_valid        (stage_valid_reg[WRITE_STAGE]),
      .write_bank         (stage_bank_reg[WRITE_STAGE]),
      .write_index_forward(stage_index_forward_reg[WRITE_STAGE]),
      .write_point_forward(point_forward),
      .write_index_reverse(stage_index_reverse_reg[WRITE_STAGE]),
      .write_point_reverse(point_reverse),
      .read_bank          (output_bank_reg),
      .read_cycle         (output_cycle_reg),
      .read_point_low     (read_point_low),
      .read_point_high    (read_point_high)
  );

  // Start output once the last row of the tick is in
  // The read cycle rests on the last point until the next tick, so the
  // reorder read does not switch in the idle cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      output_active_reg <= 1'b0;
      output_cycle_reg  <= {STEP_W{1'b0}};
      output_bank_reg   <= 1'b0;
    end else if (read_valid && read_last) begin
      output_active_reg <= 1'b1;
      output_cycle_reg  <= {STEP_W{1'b0}};
      output_bank_reg   <= read_bank;
    end else if (output_active_reg) begin
      if (output_cycle_reg == LAST_STEP) begin
        output_active_reg <= 1'b0;
      end else begin
        output_cycle_reg <= output_cycle_reg + 1'b1;
      end
    end
  end

  // Register the outputs
  assign output_first = output_cycle_reg == {STEP_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
    end else begin
      m_valid_reg <= output_active_reg;
      m_first_reg <= output_active_reg && output_first;
    end
  end

  bmcd_clock_gate output_gate (
      .clk        (clk),
      .enable     (output_active_reg),
      .test_enable(1'b0),
      .gated_clk  (output_clk)
  );

  always @(posedge output_clk) begin
    m_data_a_reg <= read_point_low;
    m_data_b_reg <= read_point_high;
  end

  bmcd_clock_gate mark_gate (
      .clk        (clk),
      .enable     (output_active_reg & output_first),
      .test_enable(1'b0),
      .gated_clk  (mark_clk)
  );

  always @(posedge mark_clk) begin
    m_tag_reg        <= record_tag_reg[output_bank_reg];
    m_saturated_reg  <= record_saturated_reg[output_bank_reg];
    m_coef_error_reg <= record_coef_error_reg[output_bank_reg];
  end

  assign m_valid      = m_valid_reg;
  assign m_first      = m_first_reg;
  assign m_data_a     = m_data_a_reg;
  assign m_data_b     = m_data_b_reg;
  assign m_tag        = m_tag_reg;
  assign m_saturated  = m_saturated_reg;
  assign m_coef_error = m_coef_error_reg;

endmodule
