`verilator_config

// Package constants are shared by every unit, and no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ks_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/ks_ram_pkg.sv"
