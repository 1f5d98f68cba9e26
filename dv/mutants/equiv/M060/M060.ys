# Both sides wrap the code table in m060_env, which holds a request of region 0x1 until its
# acknowledge. The RAMs are port-only modules whose instances become ports after flattening, so
# both sides read the same RAM data and their RAM inputs are compared like outputs.
read_slang -DSYNTHESIS rtl/common/ks_pkg.sv rtl/common/ks_ram_pkg.sv rtl/common/ks_csr_slave.sv dv/mutants/equiv/M060/ks_ram_1p.sv rtl/ingest/ks_ingest_pkg.sv rtl/ingest/ks_code_pkg.sv rtl/ingest/ks_code_check.sv rtl/ingest/ks_code_table.sv dv/mutants/equiv/M060/m060_env.sv --top m060_env --best-effort-hierarchy
hierarchy -top m060_env
proc
memory
blackbox ks_ram_1p*
flatten
expose -evert t:ks_ram_1p*
opt_clean
rename m060_env gold
design -stash gold

read_slang -DSYNTHESIS rtl/common/ks_pkg.sv rtl/common/ks_ram_pkg.sv rtl/common/ks_csr_slave.sv dv/mutants/equiv/M060/ks_ram_1p.sv rtl/ingest/ks_ingest_pkg.sv rtl/ingest/ks_code_pkg.sv rtl/ingest/ks_code_check.sv build/equiv/M060/rtl/ingest/ks_code_table.sv dv/mutants/equiv/M060/m060_env.sv --top m060_env --best-effort-hierarchy
hierarchy -top m060_env
proc
memory
blackbox ks_ram_1p*
flatten
expose -evert t:ks_ram_1p*
opt_clean
rename m060_env gate
design -stash gate

# Every port and every named signal is matched by name, except the three operation registers
# and the two words merged from op_value_r, which the mutant loads in other cycles.
design -copy-from gold gold
design -copy-from gate gate
equiv_make -blacklist dv/mutants/equiv/M060/unmatched.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 6
equiv_induct -seq 6
equiv_status -assert
