-f rtl/common/common.f
dv/unit/common/tb_ks_fifo.sv
