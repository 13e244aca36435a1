-f dv/unit/async_fifo/files.f
dv/formal/grd_async_fifo_props.sv
dv/formal/grd_async_fifo_bind.sv
