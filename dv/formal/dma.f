-f dv/unit/dma/files.f
dv/formal/grd_ring_writer_props.sv
dv/formal/grd_ring_writer_bind.sv
dv/formal/grd_dma_props.sv
dv/formal/grd_dma_bind.sv
