-f dv/top/files.f
dv/top/notch/tb_top_notch.sv
