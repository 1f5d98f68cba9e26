[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -f files.f --top ks_mapper_formal
prep -top ks_mapper_formal

[files]
../../../rtl/common/ks_pkg.sv
../../../rtl/common/ks_csr_slave.sv
../../../rtl/mapper/ks_mapper_pkg.sv
../../../rtl/mapper/ks_llr_tables.sv
../../../rtl/mapper/ks_mapper_lanes.sv
../../../rtl/mapper/ks_mapper.sv
ks_mapper_props.sv
ks_mapper_formal.sv

[file files.f]
ks_pkg.sv
ks_csr_slave.sv
ks_mapper_pkg.sv
ks_llr_tables.sv
ks_mapper_lanes.sv
ks_mapper.sv
ks_mapper_props.sv
ks_mapper_formal.sv
