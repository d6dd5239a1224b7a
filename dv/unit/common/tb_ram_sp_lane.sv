// One-port RAM lane

module tb_ram_sp_lane #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int OUTPUT_REG = 1,
    parameter int POOL = 48
) (
    input  logic clk,
    input  logic rst_n,
    input  logic next_reset,
    input  logic start,
    input  int   cycles,
    output logic done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  bmcd_ram_sp #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .OUTPUT_REG(OUTPUT_REG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  string              name;
  logic  [ WIDTH-1:0] contents    [int];
  logic  [ADDR_W-1:0] pool        [POOL];
  logic  [ WIDTH-1:0] stage       [ 1:2];
  bit                 known       [ 1:2];
  bit                 access_prev;
  int                 cycle;
  int                 checks;
  int                 reads;
  int                 writes;
  bit                 running;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    name = $sformatf("ram_sp %0dx%0d reg %0d", DEPTH, WIDTH, OUTPUT_REG);
    done = 1'b0;
    running = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    access_prev = 1'b0;
    known[1] = 1'b0;
    known[2] = 1'b0;

    // Address pool with both ends and every 256-word boundary nearby
    pool[0] = '0;
    pool[1] = ADDR_W'(DEPTH - 1);
    for (int index = 2; index < POOL; index++) begin
      if (index % 3 == 0 && DEPTH > 256) begin
        pool[index] = ADDR_W'(($urandom_range(1, DEPTH / 256 - 1) * 256) - (index % 2));
      end else begin
        pool[index] = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
    end
    wait (start);
    cycle   = 0;
    checks  = 0;
    reads   = 0;
    writes  = 0;
    running = 1'b1;
  end

  // Model the access, then drive the next one
  always @(posedge clk) begin
    if (running) begin
      if (OUTPUT_REG != 0 && access_prev) begin
        stage[2] = stage[1];
        known[2] = known[1];
      end
      if (enable) begin
        if (write) begin
          contents[int'(address)] = write_data;
          stage[1] = write_data;
          known[1] = 1'b1;
          writes++;
        end else begin
          known[1] = contents.exists(int'(address));
          stage[1] = known[1] ? contents[int'(address)] : 'x;
          reads++;
        end
      end
      access_prev = rst_n && enable;
      if (!rst_n) begin
        known[1] = 1'b0;
        known[2] = 1'b0;
      end

      cycle++;
      if (cycle >= cycles) begin
        running = 1'b0;
        enable <= 1'b0;
        $display("%s: %0d reads, %0d writes, %0d checks", name, reads, writes, checks);
        if (checks < cycles / 4) $fatal(1, "%s: only %0d checks", name, checks);
        done = 1'b1;
      end else if (next_reset) begin
        enable <= 1'b0;
      end else begin
        // Access in the first cycle after a reset
        enable <= !rst_n || ($urandom_range(0, 99) < 70);
        write <= ($urandom_range(0, 99) < (cycle < cycles / 4 ? 70 : 35));
        address <= pool[$urandom_range(0, POOL-1)];
        write_data <= random_word();
      end
    end
  end

  // Check between edges
  always @(negedge clk) begin
    if (running) begin
      int latency;
      latency = (OUTPUT_REG != 0) ? 2 : 1;
      if (known[latency]) begin
        if (read_data !== stage[latency]) begin
          $fatal(1, "%s: cycle %0d read %h, model %h", name, cycle, read_data, stage[latency]);
        end
        checks++;
      end
    end
  end

endmodule
