-f dv/top/tb_top_meas_large.f
dv/formal/grd_meas_merge_props.sv
dv/formal/grd_meas_merge_bind.sv
