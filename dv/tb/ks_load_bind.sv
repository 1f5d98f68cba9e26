bind ks_mapper ks_load_probe load_probe (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_load_valid(i_load_valid),
  .i_load_ready(o_load_ready),
  .i_load_slot(int'(i_load.slot)),
  .i_rd_valid(o_load_rd_valid),
  .i_rd_ready(i_load_rd_ready),
  .i_core_wr_valid(o_core_wr_valid),
  .i_load_end_valid(o_load_end_valid)
);

bind ks_calib ks_cal_read_probe cal_read_probe (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_rd_valid(o_cal_rd_valid),
  .i_rd_ready(i_cal_rd_ready),
  .i_rd_slot(int'(o_cal_rd_slot)),
  .i_rd_column(int'(o_cal_rd_column))
);
