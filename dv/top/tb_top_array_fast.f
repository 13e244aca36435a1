-f dv/top/files.f
dv/top/tb_top_array_fast.sv
