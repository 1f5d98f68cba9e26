-f dv/unit/mapper/files.f
dv/formal/mapper/ks_mapper_props.sv
dv/formal/mapper/ks_mapper_bind.sv
