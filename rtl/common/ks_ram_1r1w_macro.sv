module ks_ram_1r1w_macro
  import ks_ram_pkg::*;
#(
    parameter  int MACRO      = 0,
    localparam int WIDTH      = RF_WIDTH       [MACRO],
    localparam int ADDR_WIDTH = $clog2(RF_DEPTH       [MACRO])
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [     WIDTH-1:0] i_wr_mask,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  // macro names and pins follow the platform LEF
  generate
    case (MACRO)
      0: begin : g_fakeregfile_128x64
        fakeregfile_128x64 macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .rdata_out(o_rd_data),
            .wen_in(i_wr_en),
            .ren_in(i_rd_en),
            .raddr_in(i_rd_addr),
            .waddr_in(i_wr_addr),
            .wdata_in(i_wr_data),
            .wmask_in(i_wr_mask)
        );
      end
      1: begin : g_fakeregfile_64x64
        fakeregfile_64x64 macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .rdata_out(o_rd_data),
            .wen_in(i_wr_en),
            .ren_in(i_rd_en),
            .raddr_in(i_rd_addr),
            .waddr_in(i_wr_addr),
            .wdata_in(i_wr_data),
            .wmask_in(i_wr_mask)
        );
      end
      2: begin : g_fakeregfile_32x46
        fakeregfile_32x46 macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .rdata_out(o_rd_data),
            .wen_in(i_wr_en),
            .ren_in(i_rd_en),
            .raddr_in(i_rd_addr),
            .waddr_in(i_wr_addr),
            .wdata_in(i_wr_data),
            .wmask_in(i_wr_mask)
        );
      end
      default:
      begin : g_unknown
        $error("ks_ram_1r1w_macro: no macro %0d", MACRO);
      end
    endcase
  endgenerate

endmodule
