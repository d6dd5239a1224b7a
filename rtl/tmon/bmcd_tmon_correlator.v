// Unique-word correlators

module bmcd_tmon_correlator #(
    parameter integer CONTEXTS = 8,
    parameter integer C_W      = 22
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [   CONTEXTS-1:0] load,
    input  wire [   CONTEXTS-1:0] correlate,
    input  wire [   CONTEXTS-1:0] lane,
    input  wire [ 6*CONTEXTS-1:0] correlate_index,
    input  wire [32*CONTEXTS-1:0] correlate_data,
    input  wire [            2:0] read_context,
    input  wire [            4:0] read_candidate,
    output wire [        C_W-1:0] read_i,
    output wire [        C_W-1:0] read_q
);

  localparam integer CANDIDATES = 17;
  localparam [31:0] UNIQUE_WORD = 32'h2D766F08;

  reg signed [C_W-1:0] c_i_reg       [0:CONTEXTS*CANDIDATES-1];
  reg signed [C_W-1:0] c_q_reg       [0:CONTEXTS*CANDIDATES-1];

  // Pick one correlating context per lane
  reg        [    1:0] engine_valid;
  reg        [    2:0] engine_context[                    0:1];
  reg        [    5:0] engine_index  [                    0:1];
  reg        [   31:0] engine_data   [                    0:1];
  reg        [    1:0] pick_valid;
  reg        [    2:0] pick_context  [                    0:1];

  integer              engine;
  integer              candidate;
  integer              stage_engine;

  always @(*) begin
    for (engine = 0; engine < 2; engine = engine + 1) begin
      pick_valid[engine]   = 1'b0;
      pick_context[engine] = 3'd0;
      for (candidate = CONTEXTS - 1; candidate >= 0; candidate = candidate - 1) begin
        if (correlate[candidate] && lane[candidate] == engine[0]) begin
          pick_valid[engine]   = 1'b1;
          pick_context[engine] = candidate[2:0];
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

  always @(posedge clk) begin
    for (stage_engine = 0; stage_engine < 2; stage_engine = stage_engine + 1) begin
      engine_context[stage_engine] <= pick_context[stage_engine];
      engine_index[stage_engine]   <= correlate_index[pick_context[stage_engine]*6+:6];
      engine_data[stage_engine]    <= correlate_data[pick_context[stage_engine]*32+:32];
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
      wire [5:0] index = use1 ? engine_index[1] : engine_index[0];
      wire [31:0] data = use1 ? engine_data[1] : engine_data[0];
      wire signed [C_W-1:0] sample_i = {{(C_W - 16) {data[15]}}, data[15:0]};
      wire signed [C_W-1:0] sample_q = {{(C_W - 16) {data[31]}}, data[31:16]};

      for (
          slot_candidate = 0; slot_candidate < CANDIDATES; slot_candidate = slot_candidate + 1
      ) begin : g_candidate
        localparam integer ENTRY = slot_context * CANDIDATES + slot_candidate;
        wire [6:0] tap = {1'b0, index} - slot_candidate;
        wire       covered = !tap[6] && !tap[5];
        wire       negative = UNIQUE_WORD[tap[4:0]];

        always @(posedge clk) begin
          if (load[slot_context]) begin
            c_i_reg[ENTRY] <= {C_W{1'b0}};
            c_q_reg[ENTRY] <= {C_W{1'b0}};
          end else if ((use0 || use1) && covered) begin
            c_i_reg[ENTRY] <= negative ? c_i_reg[ENTRY] - sample_i : c_i_reg[ENTRY] + sample_i;
            c_q_reg[ENTRY] <= negative ? c_q_reg[ENTRY] - sample_q : c_q_reg[ENTRY] + sample_q;
          end
        end
      end
    end
  endgenerate

  wire [7:0] read_entry = {5'd0, read_context} * CANDIDATES[7:0] + {3'd0, read_candidate};

  assign read_i = c_i_reg[read_entry];
  assign read_q = c_q_reg[read_entry];

endmodule
