module ks_ram_1p #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    parameter  bit OUT_REG    = 1'b0,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);
endmodule
