// Shared RTL testbench

module tb_common;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int cycles;
  int reset_at;
  logic next_reset;
  string test;

  always #5 clk = ~clk;

  // Reset at the start and once in mid-traffic
  function automatic bit in_reset(int at);
    return at < 8 || (at >= reset_at && at < reset_at + 5);
  endfunction

  assign next_reset = in_reset(cycle + 1);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !in_reset(cycle + 1);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Lanes
  logic start_secded;
  logic start_round;
  logic start_gate;
  logic start_ram;
  logic [2:0] secded_done;
  logic [5:0] round_done;
  logic gate_done;
  logic [7:0] ram_done;

  tb_secded_lane #(
      .DATA_W(16)
  ) secded16 (
      .start(start_secded),
      .done (secded_done[0])
  );
  tb_secded_lane #(
      .DATA_W(32)
  ) secded32 (
      .start(start_secded),
      .done (secded_done[1])
  );
  tb_secded_lane #(
      .DATA_W(64)
  ) secded64 (
      .start(start_secded),
      .done (secded_done[2])
  );

  tb_round_lane #(
      .IN_W (32),
      .SHIFT(10),
      .OUT_W(18)
  ) round0 (
      .start(start_round),
      .done (round_done[0])
  );
  tb_round_lane #(
      .IN_W     (12),
      .SHIFT    (0),
      .OUT_W    (10),
      .SYMMETRIC(1)
  ) round1 (
      .start(start_round),
      .done (round_done[1])
  );
  tb_round_lane #(
      .IN_W (12),
      .SHIFT(3),
      .OUT_W(8)
  ) round2 (
      .start(start_round),
      .done (round_done[2])
  );
  tb_round_lane #(
      .IN_W     (13),
      .SHIFT    (1),
      .OUT_W    (12),
      .SYMMETRIC(1)
  ) round3 (
      .start(start_round),
      .done (round_done[3])
  );
  tb_round_lane #(
      .IN_W (10),
      .SHIFT(4),
      .OUT_W(12)
  ) round4 (
      .start(start_round),
      .done (round_done[4])
  );
  tb_round_lane #(
      .IN_W     (40),
      .SHIFT    (14),
      .OUT_W    (18),
      .SYMMETRIC(1)
  ) round5 (
      .start(start_round),
      .done (round_done[5])
  );

  tb_clock_gate_lane gate (
      .clk   (clk),
      .start (start_gate),
      .cycles(cycles),
      .done  (gate_done)
  );

  tb_ram_sp_lane #(
      .DEPTH(64),
      .WIDTH(32)
  ) ram0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[0])
  );
  tb_ram_sp_lane #(
      .DEPTH     (64),
      .WIDTH     (32),
      .OUTPUT_REG(0)
  ) ram1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[1])
  );
  tb_ram_sp_lane #(
      .DEPTH(2048),
      .WIDTH(39)
  ) ram2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[2])
  );
  tb_ram_sp_lane #(
      .DEPTH(128),
      .WIDTH(288)
  ) ram3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[3])
  );
  tb_ram_sp_lane #(
      .DEPTH     (4096),
      .WIDTH     (22),
      .OUTPUT_REG(0)
  ) ram4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[4])
  );
  tb_ram_1r1w_lane #(
      .DEPTH(32),
      .WIDTH(16)
  ) ram5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[5])
  );
  tb_ram_1r1w_lane #(
      .DEPTH(256),
      .WIDTH(100)
  ) ram6 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[6])
  );
  tb_ram_1r1w_lane #(
      .DEPTH     (128),
      .WIDTH     (40),
      .OUTPUT_REG(0)
  ) ram7 (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_reset(next_reset),
      .start     (start_ram),
      .cycles    (cycles),
      .done      (ram_done[7])
  );

  // Run the chosen group
  initial begin
    int seed;
    start_secded = 1'b0;
    start_round = 1'b0;
    start_gate = 1'b0;
    start_ram = 1'b0;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test given");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_at = cycles / 2 + 20;
    $display("tb_common: test %s, %0d cycles", test, cycles);
    wait (rst_n);
    @(posedge clk);
    case (test)
      "secded": begin
        start_secded = 1'b1;
        wait (&secded_done);
      end
      "round": begin
        start_round = 1'b1;
        wait (&round_done);
      end
      "clock_gate": begin
        start_gate = 1'b1;
        wait (gate_done);
      end
      "ram": begin
        reset_at  = cycle + cycles / 2;
        start_ram = 1'b1;
        wait (&ram_done);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("MEASURE %s_cycles %0d", test, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
