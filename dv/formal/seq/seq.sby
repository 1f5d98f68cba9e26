[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_seq_formal
prep -top ks_seq_formal

[files]
../../../rtl/common/ks_pkg.sv
../../../rtl/common/ks_ram_pkg.sv
../../../rtl/common/ks_onehot_enc.sv
../../../rtl/common/ks_rr_arb.sv
../../../rtl/common/ks_skid.sv
../../../rtl/common/ks_fifo.sv
../../../rtl/common/ks_ram_1r1w.sv
../../../rtl/seq/ks_seq_pkg.sv
../../../rtl/seq/ks_seq_engine.sv
ks_seq_props.sv
ks_seq_formal.sv

[file files.f]
ks_pkg.sv
ks_ram_pkg.sv
ks_onehot_enc.sv
ks_rr_arb.sv
ks_skid.sv
ks_fifo.sv
ks_ram_1r1w.sv
ks_seq_pkg.sv
ks_seq_engine.sv
ks_seq_props.sv
ks_seq_formal.sv
