// Two-port macro tile

module bmcd_ram_rf_tile #(
    parameter integer MACRO  = 0,
    parameter integer ADDR_W = 7,
    parameter integer WIDTH  = 64
) (
    input  wire              read_clk,
    input  wire              read_enable,
    input  wire [ADDR_W-1:0] read_address,
    output wire [ WIDTH-1:0] read_data,
    input  wire              write_clk,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] write_address,
    input  wire [ WIDTH-1:0] write_data
);

  generate
    case (MACRO)
      0: begin : g_macro
        fakeregfile_128x64 macro (
            .rclk     (read_clk),
            .ren_in   (read_enable),
            .raddr_in (read_address),
            .rdata_out(read_data),
            .wclk     (write_clk),
            .wen_in   (write_enable),
            .waddr_in (write_address),
            .wdata_in (write_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
      1: begin : g_macro
        fakeregfile_64x64 macro (
            .rclk     (read_clk),
            .ren_in   (read_enable),
            .raddr_in (read_address),
            .rdata_out(read_data),
            .wclk     (write_clk),
            .wen_in   (write_enable),
            .waddr_in (write_address),
            .wdata_in (write_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
      default:
      begin : g_macro
        fakeregfile_32x46 macro (
            .rclk     (read_clk),
            .ren_in   (read_enable),
            .raddr_in (read_address),
            .rdata_out(read_data),
            .wclk     (write_clk),
            .wen_in   (write_enable),
            .waddr_in (write_address),
            .wdata_in (write_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
    endcase
  endgenerate

endmodule
