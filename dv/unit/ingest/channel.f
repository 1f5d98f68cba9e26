+incdir+dv/unit/ingest
-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/model/ks_util.c
dv/model/ks_code.c
dv/model/ks_default_code.c
dv/model/ks_test_code.c
dv/model/ks_dense_code.c
dv/model/ks_partial_frame.c
dv/model/ks_frame.c
dv/model/ks_decoder.c
dv/model/ks_job.c
dv/unit/ingest/tb_ingest_channel.sv
dv/unit/ingest/tb_ingest_channel_small.sv
