-f rtl/common/common.f
dv/unit/common/tb_ks_fifo.sv
dv/unit/common/tb_ks_fifo_fold.sv
dv/unit/common/tb_ks_ram.sv
dv/unit/common/tb_ks_rr_arb.sv
dv/unit/common/tb_ks_skid.sv
dv/unit/common/tb_ks_popcount.sv
dv/unit/common/tb_ks_onehot_enc.sv
dv/unit/common/tb_ks_csr_slave.sv
