// Interrupts and event counters

module bmcd_csr_events (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         reg_write,
    input  wire [ 13:0] word_reg,
    input  wire [ 17:0] wdata_reg,
    input  wire         event_missing,
    input  wire         event_early,
    input  wire         event_late,
    input  wire         event_commit_done,
    input  wire         event_commit_rejected,
    input  wire         event_descriptor,
    input  wire         event_erasure,
    input  wire [  1:0] plan_single,
    input  wire [  1:0] plan_double,
    input  wire [ 10:0] plan_address_0,
    input  wire [ 10:0] plan_address_1,
    input  wire         coef_single,
    input  wire         coef_double,
    input  wire         term_single,
    input  wire         term_double,
    input  wire [ 11:0] term_address,
    input  wire         sweep_busy,
    input  wire         report_drop_event,
    input  wire         record_drop_event,
    output wire         irq,
    output wire [ 31:0] int_status,
    output wire [ 31:0] int_enable,
    output wire [415:0] counters,
    output reg  [ 11:0] plan_error_address,
    output reg  [ 11:0] term_error_address,
    output wire [ 17:0] unit_clear
);

  localparam integer COUNTERS = 13;
  localparam integer INTERRUPTS = 18;
  localparam [INTERRUPTS-1:0] INT_IMPLEMENTED = 18'h3_03FF;
  localparam integer DEMOD_COUNTERS = 10;
  localparam integer MONITOR_COUNTERS = 8;
  localparam integer UNIT_COUNTERS = DEMOD_COUNTERS + MONITOR_COUNTERS;

  // Register words
  localparam [13:0] WORD_INT_STATUS = 14'h008;
  localparam [13:0] WORD_INT_ENABLE = 14'h009;
  localparam [13:0] WORD_COUNTERS = 14'h010;
  localparam [13:0] WORD_DEMOD_COUNTERS = 14'h0D0;
  localparam [13:0] WORD_MONITOR_COUNTERS = 14'h110;

  // Interrupt causes
  localparam integer INT_COMMIT_DONE = 0;
  localparam integer INT_COMMIT_REJECTED = 1;
  localparam integer INT_STROBE_MISSING = 2;
  localparam integer INT_STROBE_EARLY = 3;
  localparam integer INT_STROBE_LATE = 4;
  localparam integer INT_PLAN_UNCORRECTABLE = 5;
  localparam integer INT_COEF_UNCORRECTABLE = 6;
  localparam integer INT_TERM_UNCORRECTABLE = 7;
  localparam integer INT_ECC_CORRECTED = 8;
  localparam integer INT_SWEEP_DONE = 9;
  localparam integer INT_REPORT_DROPPED = 16;
  localparam integer INT_RECORD_DROPPED = 17;

  reg  [   INTERRUPTS-1:0] int_status_reg;
  reg  [   INTERRUPTS-1:0] int_enable_reg;
  reg                      sweep_seen_reg;
  reg  [UNIT_COUNTERS-1:0] unit_clear_reg;

  wire [   INTERRUPTS-1:0] int_set;
  wire [     COUNTERS-1:0] counter_clear;
  wire [              1:0] counter_add    [0:COUNTERS-1];
  wire                     status_enable;
  wire                     status_clk;
  genvar index;

  // Interrupts, set wins over clear
  assign int_set[INT_COMMIT_DONE] = event_commit_done;
  assign int_set[INT_COMMIT_REJECTED] = event_commit_rejected;
  assign int_set[INT_STROBE_MISSING] = event_missing;
  assign int_set[INT_STROBE_EARLY] = event_early;
  assign int_set[INT_STROBE_LATE] = event_late;
  assign int_set[INT_PLAN_UNCORRECTABLE] = |plan_double;
  assign int_set[INT_COEF_UNCORRECTABLE] = coef_double;
  assign int_set[INT_TERM_UNCORRECTABLE] = term_double;
  assign int_set[INT_ECC_CORRECTED] = |plan_single | coef_single | term_single;
  assign int_set[INT_SWEEP_DONE] = ~sweep_busy & ~sweep_seen_reg;
  assign int_set[15:10] = 6'd0;
  assign int_set[INT_REPORT_DROPPED] = report_drop_event;
  assign int_set[INT_RECORD_DROPPED] = record_drop_event;

  // Clock the status flops only on an event, a write or a pending clear pulse
  assign status_enable = ~rst_n | reg_write | (|int_set) | (|unit_clear_reg);

  bmcd_clock_gate status_gate (
      .clk        (clk),
      .enable     (status_enable),
      .test_enable(1'b0),
      .gated_clk  (status_clk)
  );

  always @(posedge status_clk) begin
    if (!rst_n) begin
      int_status_reg <= {INTERRUPTS{1'b0}};
      int_enable_reg <= {INTERRUPTS{1'b0}};
      sweep_seen_reg <= 1'b0;
    end else begin
      sweep_seen_reg <= sweep_seen_reg | ~sweep_busy;
      int_status_reg <= (int_status_reg & ~((reg_write && word_reg == WORD_INT_STATUS) ?
          wdata_reg[INTERRUPTS-1:0] : {INTERRUPTS{1'b0}})) | int_set;
      if (reg_write && word_reg == WORD_INT_ENABLE) begin
        int_enable_reg <= wdata_reg[INTERRUPTS-1:0] & INT_IMPLEMENTED;
      end
    end
  end

  assign irq = |(int_status_reg & int_enable_reg);
  assign int_status = {{(32 - INTERRUPTS) {1'b0}}, int_status_reg};
  assign int_enable = {{(32 - INTERRUPTS) {1'b0}}, int_enable_reg};

  // Capture the last uncorrectable address
  always @(posedge status_clk) begin
    if (!rst_n) begin
      plan_error_address <= 12'd0;
      term_error_address <= 12'd0;
    end else begin
      if (plan_double[0]) begin
        plan_error_address <= {1'b0, plan_address_0};
      end else if (plan_double[1]) begin
        plan_error_address <= {1'b1, plan_address_1};
      end
      if (term_double) begin
        term_error_address <= term_address;
      end
    end
  end

  // Event counters, clear on write
  assign counter_add[0]  = {1'b0, event_missing};
  assign counter_add[1]  = {1'b0, event_early};
  assign counter_add[2]  = {1'b0, event_late};
  assign counter_add[3]  = {1'b0, event_commit_done};
  assign counter_add[4]  = {1'b0, event_commit_rejected};
  assign counter_add[5]  = {1'b0, event_descriptor};
  assign counter_add[6]  = {1'b0, event_erasure};
  assign counter_add[7]  = {1'b0, plan_single[0]} + {1'b0, plan_single[1]};
  assign counter_add[8]  = {1'b0, plan_double[0]} + {1'b0, plan_double[1]};
  assign counter_add[9]  = {1'b0, coef_single};
  assign counter_add[10] = {1'b0, coef_double};
  assign counter_add[11] = {1'b0, term_single};
  assign counter_add[12] = {1'b0, term_double};

  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      localparam [13:0] COUNTER_WORD = WORD_COUNTERS + index;
      reg  [31:0] count_reg;
      wire [32:0] sum = {1'b0, count_reg} + {31'd0, counter_add[index]};
      wire        counter_clk;

      assign counter_clear[index] = reg_write & (word_reg == COUNTER_WORD);

      // Clock the counter only when it adds or clears
      bmcd_clock_gate counter_gate (
          .clk        (clk),
          .enable     (~rst_n | counter_clear[index] | (|counter_add[index])),
          .test_enable(1'b0),
          .gated_clk  (counter_clk)
      );

      always @(posedge counter_clk) begin
        if (!rst_n) begin
          count_reg <= 32'd0;
        end else if (counter_clear[index]) begin
          count_reg <= {30'd0, counter_add[index]};
        end else if (sum[32]) begin
          count_reg <= 32'hFFFF_FFFF;
        end else begin
          count_reg <= sum[31:0];
        end
      end

      assign counters[index*32+:32] = count_reg;
    end
  endgenerate

  // Clear pulses to the unit counters
  generate
    for (index = 0; index < UNIT_COUNTERS; index = index + 1) begin : g_unit_clear
      localparam integer CLEAR_INDEX = (index < DEMOD_COUNTERS) ? index : index - DEMOD_COUNTERS;
      localparam [13:0] CLEAR_BASE = (index < DEMOD_COUNTERS) ? WORD_DEMOD_COUNTERS :
          WORD_MONITOR_COUNTERS;
      localparam [13:0] CLEAR_WORD = CLEAR_BASE + CLEAR_INDEX[13:0];

      always @(posedge status_clk) begin
        if (!rst_n) begin
          unit_clear_reg[index] <= 1'b0;
        end else begin
          unit_clear_reg[index] <= reg_write & (word_reg == CLEAR_WORD);
        end
      end
    end
  endgenerate

  assign unit_clear = unit_clear_reg;

endmodule
