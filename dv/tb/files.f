-f rtl/ks_small.f
-f dv/tb/bench.f
