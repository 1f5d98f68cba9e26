rtl/calib/ks_cal_pkg.sv
rtl/calib/ks_cal_count.sv
rtl/calib/ks_cal_derive.sv
rtl/calib/ks_cal_hold.sv
rtl/calib/ks_cal_track.sv
rtl/calib/ks_calib.sv
