rtl/seq/ks_seq_pkg.sv
rtl/seq/ks_seq_dies.sv
rtl/seq/ks_flash_port.sv
rtl/seq/ks_seq_regs.sv
rtl/seq/ks_seq_engine.sv
rtl/seq/ks_seq.sv
