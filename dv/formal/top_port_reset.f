-f dv/top/tb_top_port_reset.f
dv/formal/grd_ingest_up_port_props.sv
dv/formal/grd_ingest_up_props.sv
dv/formal/grd_ingest_up_bind.sv
