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

bind ks_top ks_slot_probe #(
  .SLOTS(NUM_SLOTS),
  .PORTS(NUM_PORTS)
) slot_probe (
  .i_clk(i_clk),
  .i_rst_n(rst_n_common && rst_n_sense),
  .i_load_end_valid(load_end_valid),
  .i_load_end_slot(int'(load_end_slot)),
  .i_hold_valid(cal_hold_valid),
  .i_hold_slot(int'(cal_hold_slot)),
  .i_cal_release_valid(cal_release_valid),
  .i_release_valid(alloc_release_valid),
  .i_release_slot(int'(alloc_release_slot)),
  .i_pending(u_sense_path.allocator.pending_r)
);
