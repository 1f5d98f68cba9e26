-f rtl/ks_large.f
-f dv/tb/bench.f
dv/tb/ks_load_bind.sv
