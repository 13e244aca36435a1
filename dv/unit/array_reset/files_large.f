+define+GRD_ARRAY_RESET_LARGE
+incdir+rtl
rtl/grd_pkg.sv
-f rtl/sim_macros.f
rtl/frontend/grd_array_pair.sv
dv/unit/array_reset/tb_array_reset.sv
