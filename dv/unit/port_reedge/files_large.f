+define+GRD_REEDGE_LARGE
+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
-f rtl/frontend/files.f
dv/unit/port_reedge/tb_port_reedge.sv
