+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
rtl/frontend/grd_sbuf_port.sv
dv/unit/sbuf_port/tb_sbuf_port.sv
