# Both sides are flattened. Ports and registers are matched by name, and every other net stays
# inside the partitions, which are collected into one so that one proof covers every register.
[gold]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/mapper/ks_mapper_pkg.sv rtl/calib/ks_cal_pkg.sv rtl/calib/ks_cal_track.sv --top ks_cal_track
prep -top ks_cal_track
flatten

[gate]
read_slang -DSYNTHESIS -Wno-index-oob -f rtl/common/common.f rtl/mapper/ks_mapper_pkg.sv rtl/calib/ks_cal_pkg.sv build/equiv/M071/rtl/calib/ks_cal_track.sv --top ks_cal_track
prep -top ks_cal_track
flatten

[match ks_cal_track]
final-gold-match i_*
final-gold-match o_*
final-gold-match *_r
gold-nomatch *

[collect ks_cal_track]
group *

[strategy sat]
use sat
depth 5
