+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
rtl/frontend/grd_sbuf_port.sv
rtl/frontend/grd_sbuf.sv
dv/unit/sbuf_stale/tb_sbuf_stale.sv
