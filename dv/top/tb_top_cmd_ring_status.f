-f dv/top/files.f
dv/top/host/grd_host_pkg.sv
dv/top/tb_top_cmd_ring_status.sv
