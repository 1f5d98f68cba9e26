bind ks_small ks_gate_known known (.*);
