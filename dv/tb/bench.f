+incdir+dv/tb
dv/tb/ks_tb_if.sv
dv/tb/ks_tb_pkg.sv
dv/tb/ks_load_probe.sv
dv/tb/ks_tb_harness.sv
dv/tb/tests/tb_top_small.sv
dv/tb/tests/tb_top_large.sv
dv/model/ks_code.c
dv/model/ks_decoder.c
dv/model/ks_default_code.c
dv/model/ks_dense_code.c
dv/model/ks_frame.c
dv/model/ks_job.c
dv/model/ks_test_code.c
dv/model/ks_util.c
dv/model/ks_expiry.c
