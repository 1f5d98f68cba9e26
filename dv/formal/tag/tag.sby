[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 4
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 16

[engines]
progress: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_tag_formal
cover: read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_tag_formal
progress: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_PROGRESS -f files.f --top ks_tag_formal
prep -top ks_tag_formal

[files]
../../../rtl/common/ks_pkg.sv
../../../rtl/common/ks_ram_pkg.sv
../../../rtl/common/ks_onehot_enc.sv
../../../rtl/common/ks_skid.sv
../../../rtl/common/ks_fifo.sv
../../../rtl/common/ks_ram_1r1w.sv
../../../rtl/front/ks_front_pkg.sv
../../../rtl/front/ks_tag_table.sv
../../../rtl/front/ks_front_check.sv
../../../rtl/front/ks_front_post.sv
ks_tag_props.sv
ks_tag_formal.sv

[file files.f]
ks_pkg.sv
ks_ram_pkg.sv
ks_onehot_enc.sv
ks_skid.sv
ks_fifo.sv
ks_ram_1r1w.sv
ks_front_pkg.sv
ks_tag_table.sv
ks_front_check.sv
ks_front_post.sv
ks_tag_props.sv
ks_tag_formal.sv
