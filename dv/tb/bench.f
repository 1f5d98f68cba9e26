+incdir+dv/tb
dv/tb/ks_tb_if.sv
dv/tb/ks_tb_pkg.sv
dv/tb/ks_tb_harness.sv
dv/tb/tests/tb_top_single.sv
dv/tb/tests/tb_top_many.sv
dv/tb/tests/tb_top_crc_fail.sv
dv/tb/tests/tb_top_reject.sv
dv/tb/tests/tb_top_cq_full.sv
dv/tb/tests/tb_top_die_contention.sv
dv/tb/tests/tb_top_dup_short.sv
dv/tb/tests/tb_top_random_init.sv
dv/tb/tests/tb_top_timeout.sv
dv/tb/tests/tb_top_late_response.sv
dv/tb/tests/tb_top_flash_errors.sv
dv/tb/tests/tb_top_erased.sv
dv/tb/tests/tb_top_misdirected.sv
dv/tb/tests/tb_top_host_errors.sv
dv/tb/tests/tb_top_reset.sv
dv/tb/tests/tb_top_stall_resume.sv
dv/tb/tests/tb_top_code_swap.sv
dv/tb/tests/tb_top_large_smoke.sv
dv/model/ks_code.c
dv/model/ks_decoder.c
dv/model/ks_default_code.c
dv/model/ks_frame.c
dv/model/ks_job.c
dv/model/ks_test_code.c
dv/model/ks_util.c
-CFLAGS -O2
