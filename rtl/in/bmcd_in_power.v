// Power and peak window

module bmcd_in_power (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire [23:0] s_data,
    input  wire [ 4:0] window,
    input  wire        restart,
    output wire [22:0] power,
    output wire [22:0] peak,
    output wire        update
);

  `include "bmcd_defs.vh"

  localparam integer SQUARE_W = 2 * (BMCD_IN_W - 1);
  localparam integer POWER_W = SQUARE_W + 1;
  localparam integer ACC_W = 44;
  localparam integer COUNT_W = 21;
  localparam [4:0] WINDOW_MIN = 5'd8;
  localparam [4:0] WINDOW_MAX = 5'd20;

  // Hold a restart until a sample can take it
  reg  restart_pending_reg;
  wire restart_request = restart | restart_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_pending_reg <= 1'b0;
    end else begin
      restart_pending_reg <= restart_request & ~s_valid;
    end
  end

  // Square stage
  wire signed [BMCD_IN_W-1:0] sample_i = s_data[BMCD_IN_W-1:0];
  wire signed [BMCD_IN_W-1:0] sample_q = s_data[2*BMCD_IN_W-1:BMCD_IN_W];
  // Squares of clamped samples fit 22 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*BMCD_IN_W-1:0] square_i = sample_i * sample_i;
  wire signed [2*BMCD_IN_W-1:0] square_q = sample_q * sample_q;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SQUARE_W-1:0] square_i_reg;
  reg [SQUARE_W-1:0] square_q_reg;
  reg square_valid_reg;
  reg square_restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
      square_restart_reg <= 1'b0;
      square_i_reg <= {SQUARE_W{1'b0}};
      square_q_reg <= {SQUARE_W{1'b0}};
    end else begin
      square_valid_reg <= s_valid;
      square_restart_reg <= s_valid & restart_request;
      square_i_reg <= square_i[SQUARE_W-1:0];
      square_q_reg <= square_q[SQUARE_W-1:0];
    end
  end

  // Sum stage
  reg [POWER_W-1:0] sample_power_reg;
  reg sample_valid_reg;
  reg sample_restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_valid_reg   <= 1'b0;
      sample_restart_reg <= 1'b0;
      sample_power_reg   <= {POWER_W{1'b0}};
    end else begin
      sample_valid_reg   <= square_valid_reg;
      sample_restart_reg <= square_restart_reg;
      sample_power_reg   <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
    end
  end

  // Window accumulation
  reg [4:0] window_clamped;

  always @(*) begin
    if (window < WINDOW_MIN) begin
      window_clamped = WINDOW_MIN;
    end else if (window > WINDOW_MAX) begin
      window_clamped = WINDOW_MAX;
    end else begin
      window_clamped = window;
    end
  end

  reg [ACC_W-1:0] acc_reg;
  reg [POWER_W-1:0] max_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [4:0] shift_reg;
  reg done_reg;

  wire window_open = sample_restart_reg || count_reg == {COUNT_W{1'b0}};
  wire [4:0] shift_next = window_open ? window_clamped : shift_reg;
  wire [COUNT_W-1:0] count_last = ({{(COUNT_W - 1) {1'b0}}, 1'b1} << shift_next) - 1'b1;
  wire [COUNT_W-1:0] count_now = window_open ? {COUNT_W{1'b0}} : count_reg;
  wire window_full = count_now == count_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg   <= {ACC_W{1'b0}};
      max_reg   <= {POWER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      shift_reg <= WINDOW_MIN;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= sample_valid_reg & window_full;
      if (sample_valid_reg) begin
        shift_reg <= shift_next;
        count_reg <= window_full ? {COUNT_W{1'b0}} : count_now + 1'b1;
        if (window_open) begin
          acc_reg <= {{(ACC_W - POWER_W) {1'b0}}, sample_power_reg};
          max_reg <= sample_power_reg;
        end else begin
          acc_reg <= acc_reg + {{(ACC_W - POWER_W) {1'b0}}, sample_power_reg};
          if (sample_power_reg > max_reg) begin
            max_reg <= sample_power_reg;
          end
        end
      end
    end
  end

  // Publish stage
  // A window mean fits the 23-bit register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] acc_scaled = acc_reg >> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [POWER_W-1:0] power_reg;
  reg [POWER_W-1:0] peak_reg;
  reg update_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      power_reg  <= {POWER_W{1'b0}};
      peak_reg   <= {POWER_W{1'b0}};
      update_reg <= 1'b0;
    end else begin
      update_reg <= done_reg;
      if (done_reg) begin
        power_reg <= acc_scaled[POWER_W-1:0];
        peak_reg  <= max_reg;
      end
    end
  end

  assign power  = power_reg;
  assign peak   = peak_reg;
  assign update = update_reg;

endmodule
