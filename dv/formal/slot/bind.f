-f dv/unit/ingest/files.f
dv/formal/slot/ks_slot_props.sv
dv/formal/slot/ks_slot_bind.sv
