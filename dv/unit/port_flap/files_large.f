+define+GRD_FLAP_LARGE
+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
-f rtl/frontend/files.f
dv/unit/port_flap/tb_port_flap.sv
