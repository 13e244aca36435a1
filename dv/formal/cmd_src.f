rtl/grd_pkg.sv
rtl/host/grd_cmd_src.sv
dv/formal/grd_cmd_src_props.sv
dv/formal/grd_cmd_src_bind.sv
dv/formal/tb_cmd_src.sv
