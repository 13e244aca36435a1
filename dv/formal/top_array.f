-f dv/top/tb_top_array.f
dv/formal/grd_array_pair_props.sv
dv/formal/grd_array_pair_bind.sv
