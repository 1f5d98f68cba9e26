-f rtl/ks_large.f
-f dv/tb/bench.f
