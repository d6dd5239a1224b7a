// FFT delay bank

module bmcd_fft_delay #(
    parameter integer DEPTH  = 16,
    parameter integer WIDTH  = 36,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_address,
    input  wire [ WIDTH-1:0] write_data,
    input  wire              read_enable,
    input  wire [ADDR_W-1:0] read_address,
    output wire [ WIDTH-1:0] read_data
);

  localparam integer RAM_MIN_DEPTH = 4;

  generate
    if (DEPTH >= RAM_MIN_DEPTH) begin : g_ram

      // The read is issued a cycle ahead and returns the word as it was
      // before that edge, which is correct for any delay of two or more.
      bmcd_ram_1r1w #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .OUTPUT_REG(0)
      ) ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (read_data),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data)
      );

    end else begin : g_flops
      wire [WIDTH-1:0] words[0:DEPTH-1];
      reg [ADDR_W-1:0] read_address_reg;
      genvar index;

      // Clock one word per write
      for (index = 0; index < DEPTH; index = index + 1) begin : g_word
        wire word_clk;
        reg [WIDTH-1:0] word_reg;
        wire select = (DEPTH == 1) || (write_address == index[ADDR_W-1:0]);

        bmcd_clock_gate word_gate (
            .clk        (clk),
            .enable     (write_enable & select),
            .test_enable(1'b0),
            .gated_clk  (word_clk)
        );

        always @(posedge word_clk) begin
          word_reg <= write_data;
        end

        assign words[index] = word_reg;
      end

      // Short delays read the array directly so a word written on the
      // previous edge is already visible.
      always @(posedge clk) begin
        if (!rst_n) begin
          read_address_reg <= {ADDR_W{1'b0}};
        end else if (read_enable) begin
          read_address_reg <= read_address;
        end
      end

      if (DEPTH == 1) begin : g_single
        wire unused_read_address = &{1'b0, read_address_reg};
        assign read_data = words[0];
      end else begin : g_many
        assign read_data = words[read_address_reg];
      end
    end
  endgenerate

endmodule
