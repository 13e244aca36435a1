-f dv/top/files.f
dv/top/tb_top_dump_burst.sv
