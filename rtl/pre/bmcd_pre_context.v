// Preamble demodulator slot context store

module bmcd_pre_context #(
    parameter integer LANE_BIT = 5,
    parameter integer WIDTH    = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             head_valid,
    input  wire [      5:0] head_slot,
    input  wire [WIDTH-1:0] write_data,
    output wire             head_ready,
    output wire             same_slot,
    output wire             loading,
    output reg              load_valid,
    output reg  [      5:0] active_slot,
    output wire [WIDTH-1:0] read_data
);

  localparam [1:0] ST_RUN = 2'd0;
  localparam [1:0] ST_ISSUE = 2'd1;
  localparam [1:0] ST_LOAD = 2'd2;

  `include "bmcd_lane_slot.vh"

  reg  [ 1:0] state_reg;
  reg         active_reg;
  reg  [31:0] context_valid_reg;

  wire [ 4:0] head_index = slot_index(head_slot);

  assign head_ready = (state_reg == ST_RUN) & head_valid;
  assign same_slot  = active_reg & (head_slot == active_slot);
  assign loading    = state_reg == ST_LOAD;

  wire       write_back = head_ready & active_reg & ~same_slot;
  wire       read_issue = head_ready & ~active_reg;

  // Select the address with active_reg, not write_back. The two agree on every
  // access, and the queue compare then stays off the macro address fanout.
  wire [4:0] context_address = active_reg ? slot_index(active_slot) : head_index;

  // Register the macro controls
  // The enable and write nets reach every tile of the context word, so they
  // leave flops and never share a net with the state update. An access then
  // takes place one cycle after its decision. The context registers hold
  // still in that cycle, because the slot is no longer active, so the write
  // data needs no register of its own.
  reg        ram_enable_reg;
  reg        ram_write_reg;
  reg  [4:0] ram_address_reg;

  // Clock the sequencer only while a head waits
  // Every access is made for a waiting head, which cannot leave before its
  // slot is loaded, so the head's valid bit covers the access to its end.
  wire       sequence_clk;
  wire       sequence_enable = ~rst_n | head_valid;

  bmcd_clock_gate sequence_gate (
      .clk        (clk),
      .enable     (sequence_enable),
      .test_enable(1'b0),
      .gated_clk  (sequence_clk)
  );

  always @(posedge sequence_clk) begin
    if (!rst_n) begin
      ram_enable_reg <= 1'b0;
      ram_write_reg  <= 1'b0;
    end else begin
      ram_enable_reg <= write_back | read_issue;
      ram_write_reg  <= write_back;
    end
  end

  always @(posedge sequence_clk) begin
    ram_address_reg <= context_address;
  end

  bmcd_ram_sp #(
      .DEPTH     (32),
      .WIDTH     (WIDTH),
      .OUTPUT_REG(0)
  ) context_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram_enable_reg),
      .write     (ram_write_reg),
      .address   (ram_address_reg),
      .write_data(write_data),
      .read_data (read_data)
  );

  // Sequence the context
  always @(posedge sequence_clk) begin
    if (!rst_n) begin
      state_reg         <= ST_RUN;
      active_reg        <= 1'b0;
      active_slot       <= 6'd0;
      context_valid_reg <= 32'd0;
      load_valid        <= 1'b0;
    end else begin
      case (state_reg)
        ST_RUN: begin
          if (write_back) begin
            active_reg <= 1'b0;
            context_valid_reg[slot_index(active_slot)] <= 1'b1;
          end else if (read_issue) begin
            state_reg  <= ST_ISSUE;
            load_valid <= context_valid_reg[head_index];
          end
        end
        ST_ISSUE: begin
          state_reg <= ST_LOAD;
        end
        default: begin
          state_reg   <= ST_RUN;
          active_reg  <= 1'b1;
          active_slot <= head_slot;
        end
      endcase
    end
  end

endmodule
