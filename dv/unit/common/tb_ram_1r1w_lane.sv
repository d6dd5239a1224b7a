// One-read one-write RAM lane

module tb_ram_1r1w_lane #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int OUTPUT_REG = 1,
    parameter int POOL = 16
) (
    input  logic clk,
    input  logic rst_n,
    input  logic next_reset,
    input  logic start,
    input  int   cycles,
    output logic done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [ WIDTH-1:0] write_data;

  bmcd_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .OUTPUT_REG(OUTPUT_REG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
  );

  string              name;
  logic  [ WIDTH-1:0] contents   [int];
  logic  [ADDR_W-1:0] pool       [POOL];
  logic  [ WIDTH-1:0] stage      [ 1:2];
  bit                 known      [ 1:2];
  bit                 read_prev;
  int                 cycle;
  int                 checks;
  int                 reads;
  int                 writes;
  int                 collisions;
  bit                 running;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    name = $sformatf("ram_1r1w %0dx%0d reg %0d", DEPTH, WIDTH, OUTPUT_REG);
    done = 1'b0;
    running = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    read_prev = 1'b0;
    known[1] = 1'b0;
    known[2] = 1'b0;

    // Small pool so reads and writes often meet on one address
    pool[0] = '0;
    pool[1] = ADDR_W'(DEPTH - 1);
    for (int index = 2; index < POOL; index++) begin
      pool[index] = ADDR_W'($urandom_range(0, DEPTH - 1));
    end
    wait (start);
    cycle = 0;
    checks = 0;
    reads = 0;
    writes = 0;
    collisions = 0;
    running = 1'b1;
  end

  // Model the access, then drive the next one
  // A read returns the word as it was before a write on the same edge.
  always @(posedge clk) begin
    if (running) begin
      if (OUTPUT_REG != 0 && read_prev) begin
        stage[2] = stage[1];
        known[2] = known[1];
      end
      if (read_enable) begin
        known[1] = contents.exists(int'(read_address));
        stage[1] = known[1] ? contents[int'(read_address)] : 'x;
        if (write_enable && write_address == read_address && known[1]) collisions++;
        reads++;
      end
      if (write_enable) begin
        contents[int'(write_address)] = write_data;
        writes++;
      end
      read_prev = rst_n && read_enable;
      if (!rst_n) begin
        known[1] = 1'b0;
        known[2] = 1'b0;
      end

      cycle++;
      if (cycle >= cycles) begin
        running = 1'b0;
        read_enable  <= 1'b0;
        write_enable <= 1'b0;
        $display("%s: %0d reads, %0d writes, %0d checks, %0d read-during-write", name, reads,
                 writes, checks, collisions);
        if (checks < cycles / 4) $fatal(1, "%s: only %0d checks", name, checks);
        if (collisions < cycles / 100) $fatal(1, "%s: only %0d collisions", name, collisions);
        done = 1'b1;
      end else if (next_reset) begin
        read_enable  <= 1'b0;
        write_enable <= 1'b0;
      end else begin
        // Read and write in the first cycle after a reset
        read_enable <= !rst_n || ($urandom_range(0, 99) < 60);
        write_enable <= !rst_n || ($urandom_range(0, 99) < 50);
        read_address <= pool[$urandom_range(0, POOL-1)];
        write_address <= pool[$urandom_range(0, POOL-1)];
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
