module ks_ram_1p_macro
  import ks_ram_pkg::*;
#(
    parameter  int MACRO      = 0,
    localparam int WIDTH      = SP_WIDTH       [MACRO],
    localparam int ADDR_WIDTH = $clog2(SP_DEPTH       [MACRO])
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  // macro names and pins follow the platform LEF
  generate
    case (MACRO)
      0: begin : g_fakeram7_256x256
        fakeram7_256x256 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      1: begin : g_fakeram7_64x256
        fakeram7_64x256 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      2: begin : g_fakeram_256x128
        fakeram_256x128 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      3: begin : g_fakeram_256x64
        fakeram_256x64 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      4: begin : g_fakeram7_128x64
        fakeram7_128x64 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      5: begin : g_fakeram7_256x32
        fakeram7_256x32 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      6: begin : g_fakeram7_256x34
        fakeram7_256x34 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      7: begin : g_fakeram7_2048x39
        fakeram7_2048x39 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      8: begin : g_fakeram_512x8
        fakeram_512x8 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      9: begin : g_fakeram_32x46
        fakeram_32x46 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      10: begin : g_fakeram7_64x28
        fakeram7_64x28 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      11: begin : g_fakeram7_64x25
        fakeram7_64x25 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      12: begin : g_fakeram_64x22
        fakeram_64x22 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      13: begin : g_fakeram7_64x21
        fakeram7_64x21 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      14: begin : g_fakeram_64x20
        fakeram_64x20 macro (
            .clk(i_clk),
            .rd_out(o_rdata),
            .we_in(i_we),
            .ce_in(i_en),
            .addr_in(i_addr),
            .wd_in(i_wdata)
        );
      end
      default:
      begin : g_unknown
        $error("ks_ram_1p_macro: no macro %0d", MACRO);
      end
    endcase
  endgenerate

endmodule
