-f dv/unit/front/files.f
dv/formal/tag/ks_tag_props.sv
dv/formal/tag/ks_tag_bind.sv
