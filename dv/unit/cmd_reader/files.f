+incdir+dv/top
rtl/grd_pkg.sv
rtl/host/grd_cmd_reader.sv
dv/unit/cmd_reader/tb_cmd_reader.sv
