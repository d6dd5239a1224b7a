// One-port macro tile

module bmcd_ram_sp_tile #(
    parameter integer MACRO  = 0,
    parameter integer ADDR_W = 11,
    parameter integer WIDTH  = 39
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] address,
    input  wire [ WIDTH-1:0] write_data,
    output wire [ WIDTH-1:0] read_data
);

  generate
    case (MACRO)
      0: begin : g_macro
        fakeram7_2048x39 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      1: begin : g_macro
        fakeram7_256x256 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      2: begin : g_macro
        fakeram7_256x34 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      3: begin : g_macro
        fakeram7_256x32 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      4: begin : g_macro
        fakeram7_128x64 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      5: begin : g_macro
        fakeram7_64x256 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      6: begin : g_macro
        fakeram7_64x28 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      7: begin : g_macro
        fakeram7_64x25 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      8: begin : g_macro
        fakeram7_64x21 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      9: begin : g_macro
        fakeram_256x128 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      10: begin : g_macro
        fakeram_256x64 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      11: begin : g_macro
        fakeram_512x8 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      12: begin : g_macro
        fakeram_64x22 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      13: begin : g_macro
        fakeram_64x20 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
      default:
      begin : g_macro
        fakeram_32x46 macro (
            .rd_out (read_data),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (enable)
        );
      end
    endcase
  endgenerate

endmodule
