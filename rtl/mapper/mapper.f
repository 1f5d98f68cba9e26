rtl/mapper/ks_mapper_pkg.sv
rtl/mapper/ks_llr_tables.sv
rtl/mapper/ks_mapper_lanes.sv
rtl/mapper/ks_mapper.sv
rtl/mapper/ks_dispatcher.sv
