module ks_ram_1r1w
  import ks_ram_pkg::*;
#(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    parameter  bit OUT_REG    = 1'b0,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  // A read and a write of the same address in one cycle return the old data, in both the flop and
  // the macro forms.
  logic [WIDTH-1:0] read_data;

  if (use_flops(WIDTH, DEPTH)) begin : g_flops
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) memory[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rdata_r <= memory[i_rd_addr];
    end

    assign read_data = rdata_r;

  end else begin : g_macros
    localparam int MACRO = rf_macro(WIDTH, DEPTH);
    localparam int MACRO_WIDTH = RF_WIDTH[MACRO];
    localparam int MACRO_DEPTH = RF_DEPTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_WIDTH-1:0] wr_data_padded;
    logic [    PADDED_WIDTH-1:0] rd_data_rows   [2**ROW_WIDTH];
    logic [MACRO_ADDR_WIDTH-1:0] wr_macro_addr;
    logic [MACRO_ADDR_WIDTH-1:0] rd_macro_addr;
    logic [       ROW_WIDTH-1:0] wr_row;
    logic [       ROW_WIDTH-1:0] rd_row;
    logic [       ROW_WIDTH-1:0] rd_row_r;

    assign wr_data_padded = PADDED_WIDTH'(i_wr_data);
    assign wr_macro_addr  = MACRO_ADDR_WIDTH'(i_wr_addr);
    assign rd_macro_addr  = MACRO_ADDR_WIDTH'(i_rd_addr);

    if (ROWS > 1) begin : g_row
      assign wr_row = ROW_WIDTH'(i_wr_addr >> MACRO_ADDR_WIDTH);
      assign rd_row = ROW_WIDTH'(i_rd_addr >> MACRO_ADDR_WIDTH);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = ROWS; r < 2 ** ROW_WIDTH; r++) begin : g_unused_rows
      assign rd_data_rows[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        ks_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) tile (
            .i_clk    (i_clk),
            .i_wr_en  (i_wr_en && wr_row == ROW_WIDTH'(r)),
            .i_wr_addr(wr_macro_addr),
            .i_wr_data(wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en  (i_rd_en && rd_row == ROW_WIDTH'(r)),
            .i_rd_addr(rd_macro_addr),
            .o_rd_data(rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign read_data = WIDTH'(rd_data_rows[rd_row_r]);
  end

  if (OUT_REG) begin : g_out_reg
    logic [WIDTH-1:0] rd_data_out_r;

    always_ff @(posedge i_clk) rd_data_out_r <= read_data;

    assign o_rd_data = rd_data_out_r;
  end else begin : g_out_direct
    assign o_rd_data = read_data;
  end

endmodule
