module ks_common_lint (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    input  logic          i_ready,
    input  logic          i_enable,
    input  logic          i_write,
    input  logic [  11:0] i_addr,
    input  logic [   9:0] i_rd_addr,
    input  logic [2047:0] i_data,
    input  logic [   4:0] i_request,
    output logic          o_small_ready,
    output logic          o_small_valid,
    output logic [   7:0] o_small_data,
    output logic [   2:0] o_small_count,
    output logic          o_small_full,
    output logic          o_small_empty,
    output logic          o_large_ready,
    output logic          o_large_valid,
    output logic [  39:0] o_large_data,
    output logic [   9:0] o_large_count,
    output logic          o_large_full,
    output logic          o_large_empty,
    output logic          o_skid_ready,
    output logic          o_skid_valid,
    output logic [  15:0] o_skid_data,
    output logic [   4:0] o_grant,
    output logic [   2:0] o_grant_index,
    output logic          o_grant_valid,
    output logic [  12:0] o_ones,
    output logic [  17:0] o_flop_rdata,
    output logic [ 255:0] o_bank_rdata,
    output logic [ 143:0] o_code_rdata,
    output logic [2047:0] o_posterior_rdata,
    output logic [ 255:0] o_signs_rdata,
    output logic [  45:0] o_check_rdata
);

  // small and RAM-backed FIFOs
  ks_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) small_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_valid),
      .o_push_ready(o_small_ready),
      .i_push_data (i_data[7:0]),
      .o_pop_valid (o_small_valid),
      .i_pop_ready (i_ready),
      .o_pop_data  (o_small_data),
      .o_count     (o_small_count),
      .o_full      (o_small_full),
      .o_empty     (o_small_empty)
  );

  ks_fifo #(
      .WIDTH(40),
      .DEPTH(600)
  ) large_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_valid),
      .o_push_ready(o_large_ready),
      .i_push_data (i_data[39:0]),
      .o_pop_valid (o_large_valid),
      .i_pop_ready (i_ready),
      .o_pop_data  (o_large_data),
      .o_count     (o_large_count),
      .o_full      (o_large_full),
      .o_empty     (o_large_empty)
  );

  ks_skid #(
      .WIDTH(16)
  ) skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_skid_ready),
      .i_data (i_data[15:0]),
      .o_valid(o_skid_valid),
      .i_ready(i_ready),
      .o_data (o_skid_data)
  );

  ks_rr_arb #(
      .N(5)
  ) arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (i_request),
      .i_advance    (i_ready && o_grant_valid),
      .o_grant      (o_grant),
      .o_grant_index(o_grant_index),
      .o_grant_valid(o_grant_valid)
  );

  ks_popcount #(
      .WIDTH(4096)
  ) popcount (
      .i_bits ({i_data, i_data ^ {i_data[2046:0], i_valid}}),
      .o_count(o_ones)
  );

  // RAM shapes of the design
  ks_ram_1p #(
      .WIDTH  (18),
      .DEPTH  (100),
      .OUT_REG(1'b1)
  ) flop_ram (
      .i_clk  (i_clk),
      .i_en   (i_enable),
      .i_we   (i_write),
      .i_addr (i_addr[6:0]),
      .i_wdata(i_data[17:0]),
      .o_rdata(o_flop_rdata)
  );

  ks_ram_1p #(
      .WIDTH(256),
      .DEPTH(2560)
  ) soft_bank (
      .i_clk  (i_clk),
      .i_en   (i_enable),
      .i_we   (i_write),
      .i_addr (i_addr),
      .i_wdata(i_data[255:0]),
      .o_rdata(o_bank_rdata)
  );

  ks_ram_1p #(
      .WIDTH(144),
      .DEPTH(1280)
  ) code_columns (
      .i_clk  (i_clk),
      .i_en   (i_enable),
      .i_we   (i_write),
      .i_addr (i_addr[10:0]),
      .i_wdata(i_data[143:0]),
      .o_rdata(o_code_rdata)
  );

  ks_ram_1r1w #(
      .WIDTH(2048),
      .DEPTH(160)
  ) posterior (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(i_addr[7:0]),
      .i_wr_data(i_data),
      .i_rd_en  (i_enable),
      .i_rd_addr(i_rd_addr[7:0]),
      .o_rd_data(o_posterior_rdata)
  );

  ks_ram_1r1w #(
      .WIDTH  (256),
      .DEPTH  (640),
      .OUT_REG(1'b1)
  ) signs (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(i_addr[9:0]),
      .i_wr_data(i_data[255:0]),
      .i_rd_en  (i_enable),
      .i_rd_addr(i_rd_addr[9:0]),
      .o_rd_data(o_signs_rdata)
  );

  ks_ram_1r1w #(
      .WIDTH(46),
      .DEPTH(16)
  ) check_state (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(i_addr[3:0]),
      .i_wr_data(i_data[45:0]),
      .i_rd_en  (i_enable),
      .i_rd_addr(i_rd_addr[3:0]),
      .o_rd_data(o_check_rdata)
  );

endmodule
