-f dv/top/files.f
dv/top/tb_top_port_full_reset.sv
