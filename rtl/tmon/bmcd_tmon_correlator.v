// Unique-word correlators

module bmcd_tmon_correlator #(
    parameter integer CONTEXTS = 8,
    parameter integer C_W      = 22
) (
    clk,
    rst_n,
    load,
    correlate,
    lane,
    correlate_index,
    correlate_data,
    read_context,
    read_candidate,
    read_i,
    read_q
);

  `include "bmcd_defs.vh"

  localparam integer DATA_W = 2 * BMCD_SAMPLE_W;
  localparam integer INDEX_W = 6;
  localparam integer CANDIDATES = BMCD_UW_CANDIDATES;

  input wire clk;
  input wire rst_n;
  input wire [CONTEXTS-1:0] load;
  input wire [CONTEXTS-1:0] correlate;
  input wire [CONTEXTS-1:0] lane;
  input wire [INDEX_W*CONTEXTS-1:0] correlate_index;
  input wire [DATA_W*CONTEXTS-1:0] correlate_data;
  input wire [BMCD_CONTEXT_W-1:0] read_context;
  input wire [BMCD_JOB_W-1:0] read_candidate;
  output wire [C_W-1:0] read_i;
  output wire [C_W-1:0] read_q;

  wire [CONTEXTS*C_W-1:0] context_read_i;
  wire [CONTEXTS*C_W-1:0] context_read_q;

  // Pick one correlating context per lane
  reg [1:0] engine_valid;
  reg [BMCD_CONTEXT_W-1:0] engine_context[0:1];
  reg [INDEX_W-1:0] engine_index[0:1];
  reg [DATA_W-1:0] engine_data[0:1];
  reg [1:0] pick_valid;
  reg [BMCD_CONTEXT_W-1:0] pick_context[0:1];

  integer engine;
  integer candidate;
  integer stage_engine;

  always @(*) begin
    for (engine = 0; engine < 2; engine = engine + 1) begin
      pick_valid[engine]   = 1'b0;
      pick_context[engine] = {BMCD_CONTEXT_W{1'b0}};
      for (candidate = CONTEXTS - 1; candidate >= 0; candidate = candidate - 1) begin
        if (correlate[candidate] && lane[candidate] == engine[0]) begin
          pick_valid[engine]   = 1'b1;
          pick_context[engine] = candidate[BMCD_CONTEXT_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_valid <= 2'b00;
    end else begin
      engine_valid <= pick_valid;
    end
  end

  // Clock the engine operands only for a picked sample, since they are read only behind
  // engine_valid
  wire engine_clk;

  bmcd_clock_gate engine_gate (
      .clk        (clk),
      .enable     (|pick_valid),
      .test_enable(1'b0),
      .gated_clk  (engine_clk)
  );

  always @(posedge engine_clk) begin
    for (stage_engine = 0; stage_engine < 2; stage_engine = stage_engine + 1) begin
      engine_context[stage_engine] <= pick_context[stage_engine];
      engine_index[stage_engine]   <= correlate_index[pick_context[stage_engine]*INDEX_W+:INDEX_W];
      engine_data[stage_engine]    <= correlate_data[pick_context[stage_engine]*DATA_W+:DATA_W];
    end
  end

  // Add the sample to every candidate that has it under the word
  genvar slot_context;
  genvar slot_candidate;
  generate
    for (
        slot_context = 0; slot_context < CONTEXTS; slot_context = slot_context + 1
    ) begin : g_context
      wire use0 = engine_valid[0] && engine_context[0] == slot_context;
      wire use1 = engine_valid[1] && engine_context[1] == slot_context;
      wire [INDEX_W-1:0] index = use1 ? engine_index[1] : engine_index[0];
      wire [DATA_W-1:0] data = use1 ? engine_data[1] : engine_data[0];
      wire signed [C_W-1:0] sample_i = {
        {(C_W - BMCD_SAMPLE_W) {data[BMCD_SAMPLE_W-1]}}, data[BMCD_SAMPLE_W-1:0]
      };
      wire signed [C_W-1:0] sample_q = {
        {(C_W - BMCD_SAMPLE_W) {data[DATA_W-1]}}, data[DATA_W-1:BMCD_SAMPLE_W]
      };
      wire candidates_clk;
      reg signed [C_W-1:0] c_i_reg[0:CANDIDATES-1];
      reg signed [C_W-1:0] c_q_reg[0:CANDIDATES-1];

      // Clock the candidates of this context only on its load and its correlated samples
      bmcd_clock_gate candidates_gate (
          .clk        (clk),
          .enable     (load[slot_context] | use0 | use1),
          .test_enable(1'b0),
          .gated_clk  (candidates_clk)
      );

      for (
          slot_candidate = 0; slot_candidate < CANDIDATES; slot_candidate = slot_candidate + 1
      ) begin : g_candidate
        wire [INDEX_W:0] tap = {1'b0, index} - slot_candidate[INDEX_W:0];
        wire covered = !tap[INDEX_W] && !tap[INDEX_W-1];
        wire negative = BMCD_UNIQUE_WORD[tap[4:0]];

        always @(posedge candidates_clk) begin
          if (load[slot_context]) begin
            c_i_reg[slot_candidate] <= {C_W{1'b0}};
            c_q_reg[slot_candidate] <= {C_W{1'b0}};
          end else if ((use0 || use1) && covered) begin
            c_i_reg[slot_candidate] <= negative ? c_i_reg[slot_candidate] - sample_i :
                c_i_reg[slot_candidate] + sample_i;
            c_q_reg[slot_candidate] <= negative ? c_q_reg[slot_candidate] - sample_q :
                c_q_reg[slot_candidate] + sample_q;
          end
        end
      end

      // Read port, the candidate first and then the context
      assign context_read_i[slot_context*C_W+:C_W] = c_i_reg[read_candidate];
      assign context_read_q[slot_context*C_W+:C_W] = c_q_reg[read_candidate];
    end
  endgenerate

  assign read_i = context_read_i[read_context*C_W+:C_W];
  assign read_q = context_read_q[read_context*C_W+:C_W];

endmodule
