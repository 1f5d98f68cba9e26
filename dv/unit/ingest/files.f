+incdir+dv/unit/ingest
-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/model/ks_util.c
dv/model/ks_code.c
dv/model/ks_default_code.c
dv/model/ks_test_code.c
dv/model/ks_frame.c
dv/model/ks_decoder.c
dv/model/ks_job.c
dv/unit/ingest/tb_code_table.sv
dv/unit/ingest/tb_sense_path.sv
dv/unit/ingest/tb_sense_path_small.sv
