-f dv/unit/port_flap/files.f
dv/formal/grd_ingest_up_port_props.sv
dv/formal/grd_ingest_up_props.sv
dv/formal/grd_ingest_up_bind.sv
