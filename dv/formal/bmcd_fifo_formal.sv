// FIFO order proof

module bmcd_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] head;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;

  bmcd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Start in reset
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // Accepted transfers
  wire accept_push = push && !full;
  wire accept_pop = pop && !empty;

  // Reference occupancy
  logic [COUNT_W:0] model_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_reg <= '0;
    end else begin
      model_count_reg <= model_count_reg + (COUNT_W + 1)'(accept_push) - (COUNT_W + 1)'(accept_pop);
    end
  end

  // Follow one token chosen by the solver
  logic tracked_reg;
  logic [WIDTH-1:0] tracked_data_reg;
  logic [COUNT_W:0] position_reg;
  logic departed_reg;

  wire take_token = accept_push && track && !tracked_reg;
  wire token_leaves = tracked_reg && !departed_reg && accept_pop && (position_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg  <= 1'b0;
      departed_reg <= 1'b0;
      position_reg <= '0;
    end else if (take_token) begin
      tracked_reg      <= 1'b1;
      tracked_data_reg <= push_data;
      position_reg     <= model_count_reg - (COUNT_W + 1)'(accept_pop);
    end else if (tracked_reg && !departed_reg && accept_pop) begin
      if (position_reg == '0) departed_reg <= 1'b1;
      else position_reg <= position_reg - 1'b1;
    end
  end

  // Occupancy and flags
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (model_count_reg <= DEPTH);
      assert (count == model_count_reg[COUNT_W-1:0]);
      assert (empty == (model_count_reg == '0));
      assert (full == (model_count_reg == DEPTH));
    end
  end

  // Token leaves in order with its data, exactly once
  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      if (token_leaves) assert (head == tracked_data_reg);
      if (tracked_reg && !departed_reg) assert (position_reg < model_count_reg);
    end
  end

  // Pointer invariant for induction
  wire [POINTER_W:0] pointer_gap = (dut.write_pointer_reg >= dut.read_pointer_reg) ?
      dut.write_pointer_reg - dut.read_pointer_reg :
      DEPTH + dut.write_pointer_reg - dut.read_pointer_reg;

  always_ff @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (dut.write_pointer_reg < DEPTH && dut.read_pointer_reg < DEPTH);
      assert (pointer_gap == ((model_count_reg == DEPTH) ? 0 : model_count_reg));
    end
  end

  // Token still held where its position says
  wire [POINTER_W:0] token_slot_raw = dut.read_pointer_reg + position_reg;
  wire [POINTER_W:0] token_slot = (token_slot_raw >= DEPTH) ? token_slot_raw - DEPTH : token_slot_raw;

  always_ff @(posedge clk) begin
    if (rst_n && started_reg && tracked_reg && !departed_reg) begin
      assert (dut.entry_reg[token_slot] == tracked_data_reg);
    end
  end

endmodule
