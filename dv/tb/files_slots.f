-f rtl/ks_large.f
-f dv/tb/bench.f
dv/tb/ks_load_bind.sv
dv/tb/ks_status_bind.sv
dv/formal/mapper/ks_mapper_props.sv
dv/formal/mapper/ks_mapper_bind.sv
dv/tb/tests/tb_top_large_slots2.sv
dv/tb/tests/tb_top_large_slots4.sv
dv/tb/tests/tb_top_large_slots6.sv
dv/tb/tests/tb_top_large_slots8.sv
