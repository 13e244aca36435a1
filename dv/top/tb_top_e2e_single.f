-f dv/top/files.f
dv/top/tb_top_e2e_single.sv
