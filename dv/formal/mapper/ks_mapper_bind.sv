bind ks_mapper ks_mapper_props mapper_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .load_fire     (i_load_valid && o_load_ready),
    .load_slot     (i_load.slot),
    .load_nb       (i_load.params.nb),
    .rd_valid      (o_load_rd_valid),
    .rd_ready      (i_load_rd_ready),
    .rd_slot       (o_load_rd_slot),
    .rd_answer     (i_load_rd_data_valid),
    .load_end_valid(o_load_end_valid),
    .load_end_slot (o_load_end_slot)
);
