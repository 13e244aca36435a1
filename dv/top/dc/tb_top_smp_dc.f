-f dv/top/files.f
dv/top/dc/tb_top_smp_dc.sv
