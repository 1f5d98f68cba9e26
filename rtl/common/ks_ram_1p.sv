module ks_ram_1p
  import ks_ram_pkg::*;
#(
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

  // Read data is defined only in the cycle after a read (two with OUT_REG). The macros leave it
  // undefined after a write.
  logic [WIDTH-1:0] read_data;

  if (use_flops(WIDTH, DEPTH)) begin : g_flops
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) memory[i_addr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rdata_r <= memory[i_addr];
    end

    assign read_data = rdata_r;

  end else begin : g_macros
    localparam int MACRO = sp_macro(WIDTH, DEPTH);
    localparam int MACRO_WIDTH = SP_WIDTH[MACRO];
    localparam int MACRO_DEPTH = SP_DEPTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_WIDTH-1:0] wdata_padded;
    logic [    PADDED_WIDTH-1:0] rdata_rows   [2**ROW_WIDTH];
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [       ROW_WIDTH-1:0] row;
    logic [       ROW_WIDTH-1:0] read_row_r;

    assign wdata_padded = PADDED_WIDTH'(i_wdata);
    assign macro_addr   = MACRO_ADDR_WIDTH'(i_addr);

    if (ROWS > 1) begin : g_row
      assign row = ROW_WIDTH'(i_addr >> MACRO_ADDR_WIDTH);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = ROWS; r < 2 ** ROW_WIDTH; r++) begin : g_unused_rows
      assign rdata_rows[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        ks_ram_1p_macro #(
            .MACRO(MACRO)
        ) tile (
            .i_clk  (i_clk),
            .i_en   (i_en && row == ROW_WIDTH'(r)),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // the row mux follows the address of the last read, which the macros also hold
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) read_row_r <= row;
    end

    assign read_data = WIDTH'(rdata_rows[read_row_r]);
  end

  if (OUT_REG) begin : g_out_reg
    logic [WIDTH-1:0] rdata_out_r;

    always_ff @(posedge i_clk) rdata_out_r <= read_data;

    assign o_rdata = rdata_out_r;
  end else begin : g_out_direct
    assign o_rdata = read_data;
  end

endmodule
