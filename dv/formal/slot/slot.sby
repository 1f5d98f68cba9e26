[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 4
progress: mode prove
progress: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_slot_formal
cover: read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_slot_formal
progress: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_PROGRESS -f files.f --top ks_slot_formal
prep -top ks_slot_formal

[files]
../../../rtl/common/ks_pkg.sv
../../../rtl/common/ks_ram_pkg.sv
../../../rtl/common/ks_onehot_enc.sv
../../../rtl/common/ks_rr_arb.sv
../../../rtl/common/ks_fifo.sv
../../../rtl/common/ks_skid.sv
../../../rtl/common/ks_ram_1r1w.sv
../../../rtl/ingest/ks_ingest_pkg.sv
../../../rtl/ingest/ks_slot_alloc.sv
../../../rtl/ingest/ks_soft_slot.sv
../../../rtl/ingest/ks_soft_buffer.sv
ks_ram_1p_stub.sv
ks_slot_props.sv
ks_slot_formal.sv

[file files.f]
ks_pkg.sv
ks_ram_pkg.sv
ks_onehot_enc.sv
ks_rr_arb.sv
ks_fifo.sv
ks_skid.sv
ks_ram_1r1w.sv
ks_ingest_pkg.sv
ks_slot_alloc.sv
ks_soft_slot.sv
ks_soft_buffer.sv
ks_ram_1p_stub.sv
ks_slot_props.sv
ks_slot_formal.sv
