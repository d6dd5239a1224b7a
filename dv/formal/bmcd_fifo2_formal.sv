// Two-input FIFO order proof

module bmcd_fifo2_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push0,
    input logic [WIDTH-1:0] push0_data,
    input logic             push1,
    input logic [WIDTH-1:0] push1_data,
    input logic             pop,
    input logic             track,
    input logic             track_lane
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int POINTER_W = $clog2(DEPTH);

  logic [WIDTH-1:0] head;
  logic empty;
  logic [COUNT_W-1:0] count;
  logic overrun;

  bmcd_fifo2 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push0     (push0),
      .push0_data(push0_data),
      .push1     (push1),
      .push1_data(push1_data),
      .pop       (pop),
      .head      (head),
      .empty     (empty),
      .count     (count),
      .overrun   (overrun)
  );

  // Start in reset
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Callers never push past the room that overrun reports
  always_comb begin
    if (rst_n) assume (!overrun);
  end

  wire accept_pop = pop && !empty;

  // Reference occupancy
  logic [COUNT_W:0] model_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_reg <= '0;
    end else begin
      model_count_reg <= model_count_reg + (COUNT_W + 1)'(push0) + (COUNT_W + 1)'(push1) -
          (COUNT_W + 1)'(accept_pop);
    end
  end

  // Follow one token from either lane
  logic tracked_reg;
  logic [WIDTH-1:0] tracked_data_reg;
  logic [COUNT_W:0] position_reg;
  logic departed_reg;

  wire take0 = track && !track_lane && push0;
  wire take1 = track && track_lane && push1;
  wire take_token = (take0 || take1) && !tracked_reg;
  wire [COUNT_W:0] ahead = model_count_reg - (COUNT_W + 1)'(accept_pop) +
      (COUNT_W + 1)'(take1 && push0);
  wire token_leaves = tracked_reg && !departed_reg && accept_pop && (position_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg  <= 1'b0;
      departed_reg <= 1'b0;
      position_reg <= '0;
    end else if (take_token) begin
      tracked_reg      <= 1'b1;
      tracked_data_reg <= take1 ? push1_data : push0_data;
      position_reg     <= ahead;
    end else if (tracked_reg && !departed_reg && accept_pop) begin
      if (position_reg == '0) departed_reg <= 1'b1;
      else position_reg <= position_reg - 1'b1;
    end
  end

  // Occupancy, order and data
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (model_count_reg <= DEPTH);
      assert (count == model_count_reg[COUNT_W-1:0]);
      assert (empty == (model_count_reg == '0));
      if (token_leaves) assert (head == tracked_data_reg);
      if (tracked_reg && !departed_reg) assert (position_reg < model_count_reg);
    end
  end

  // Pointer and storage invariants for induction
  wire [POINTER_W-1:0] pointer_gap = dut.write_pointer_reg - dut.read_pointer_reg;
  wire [POINTER_W-1:0] token_slot = dut.read_pointer_reg + position_reg[POINTER_W-1:0];

  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (pointer_gap == model_count_reg[POINTER_W-1:0]);
      if (tracked_reg && !departed_reg) assert (dut.entry_reg[token_slot] == tracked_data_reg);
    end
  end

endmodule
