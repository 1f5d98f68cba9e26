-f rtl/common/common.f
-f rtl/mapper/mapper.f
-f rtl/calib/calib.f
dv/model/ks_util.c
dv/model/ks_code.c
dv/model/ks_default_code.c
dv/model/ks_test_code.c
dv/model/ks_frame.c
dv/model/ks_decoder.c
dv/model/ks_job.c
dv/unit/calib/tb_calib_track.sv
