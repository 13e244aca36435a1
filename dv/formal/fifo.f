-f dv/unit/fifo/files.f
dv/formal/grd_fifo_props.sv
dv/formal/grd_fifo_bind.sv
