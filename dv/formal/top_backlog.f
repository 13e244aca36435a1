-f dv/top/tb_top_e2e_backlog.f
dv/formal/grd_fifo_props.sv
dv/formal/grd_fifo_bind.sv
dv/formal/grd_async_fifo_props.sv
dv/formal/grd_async_fifo_bind.sv
dv/formal/grd_cmd_src_props.sv
dv/formal/grd_cmd_src_bind.sv
dv/formal/grd_ring_writer_props.sv
dv/formal/grd_ring_writer_bind.sv
dv/formal/grd_dma_props.sv
dv/formal/grd_dma_bind.sv
dv/formal/grd_sched_pick_props.sv
dv/formal/grd_sched_pick_bind.sv
dv/formal/grd_sched_props.sv
dv/formal/grd_sched_bind.sv
dv/formal/grd_meas_merge_props.sv
dv/formal/grd_meas_merge_bind.sv
dv/formal/grd_meas_props.sv
dv/formal/grd_meas_bind.sv
