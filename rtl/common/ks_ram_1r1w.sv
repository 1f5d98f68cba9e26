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
  // the macro forms. Where entries are packed, a write changes only its own entry through the
  // macro's write mask, so a read of the other entry of the word in that cycle is unaffected.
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
    localparam int PACK = rf_pack(WIDTH, DEPTH, MACRO_WIDTH, MACRO_DEPTH);
    localparam int PACK_WIDTH = (PACK > 1) ? $clog2(PACK) : 1;
    localparam int PACK_SHIFT = $clog2(PACK);
    localparam int WORD_WIDTH = WIDTH * PACK;
    localparam int WORDS = ceil_div(DEPTH, PACK);
    localparam int COLUMNS = ceil_div(WORD_WIDTH, MACRO_WIDTH);
    localparam int ROWS = ceil_div(WORDS, MACRO_DEPTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_WIDTH-1:0] wr_data_padded;
    logic [    PADDED_WIDTH-1:0] wr_mask_padded;
    logic [    PADDED_WIDTH-1:0] rd_data_rows   [2**ROW_WIDTH];
    logic [      WORD_WIDTH-1:0] rd_word;
    logic [      ADDR_WIDTH-1:0] wr_word;
    logic [      ADDR_WIDTH-1:0] rd_word_addr;
    logic [MACRO_ADDR_WIDTH-1:0] wr_macro_addr;
    logic [MACRO_ADDR_WIDTH-1:0] rd_macro_addr;
    logic [       ROW_WIDTH-1:0] wr_row;
    logic [       ROW_WIDTH-1:0] rd_row;
    logic [       ROW_WIDTH-1:0] rd_row_r;

    assign wr_word       = i_wr_addr >> PACK_SHIFT;
    assign rd_word_addr  = i_rd_addr >> PACK_SHIFT;
    assign wr_macro_addr = MACRO_ADDR_WIDTH'(wr_word);
    assign rd_macro_addr = MACRO_ADDR_WIDTH'(rd_word_addr);

    // entries packed side by side in a word
    if (PACK > 1) begin : g_packed
      logic [PACK_WIDTH-1:0] wr_entry;
      logic [PACK_WIDTH-1:0] rd_entry;
      logic [PACK_WIDTH-1:0] rd_entry_r;

      assign wr_entry = PACK_WIDTH'(i_wr_addr);
      assign rd_entry = PACK_WIDTH'(i_rd_addr);

      always_comb begin
        wr_data_padded = '0;
        wr_mask_padded = '0;
        for (int e = 0; e < PACK; e++) begin
          wr_data_padded[e*WIDTH+:WIDTH] = i_wr_data;
          wr_mask_padded[e*WIDTH+:WIDTH] = {WIDTH{wr_entry == PACK_WIDTH'(e)}};
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) rd_entry_r <= rd_entry;
      end

      assign read_data = rd_word[rd_entry_r*WIDTH+:WIDTH];
    end else begin : g_unpacked
      assign wr_data_padded = PADDED_WIDTH'(i_wr_data);
      assign wr_mask_padded = '1;
      assign read_data = rd_word;
    end

    if (ROWS > 1) begin : g_row
      assign wr_row = ROW_WIDTH'(wr_word >> MACRO_ADDR_WIDTH);
      assign rd_row = ROW_WIDTH'(rd_word_addr >> MACRO_ADDR_WIDTH);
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
            .i_wr_mask(wr_mask_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en  (i_rd_en && rd_row == ROW_WIDTH'(r)),
            .i_rd_addr(rd_macro_addr),
            .o_rd_data(rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign rd_word = WORD_WIDTH'(rd_data_rows[rd_row_r]);
  end

  if (OUT_REG) begin : g_out_reg
    logic [WIDTH-1:0] rd_data_out_r;

    always_ff @(posedge i_clk) rd_data_out_r <= read_data;

    assign o_rd_data = rd_data_out_r;
  end else begin : g_out_direct
    assign o_rd_data = read_data;
  end

endmodule
