dv/unit/model/tb_ks_model.sv
dv/model/ks_util.c
dv/model/ks_code.c
dv/model/ks_default_code.c
dv/model/ks_test_code.c
dv/model/ks_frame.c
dv/model/ks_decoder.c
dv/model/ks_job.c
dv/unit/model/ks_model_selftest.c
