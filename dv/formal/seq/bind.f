-f dv/unit/seq/files.f
dv/formal/seq/ks_seq_props.sv
dv/formal/seq/ks_seq_bind.sv
