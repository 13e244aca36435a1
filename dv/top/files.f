-f rtl/grd_gnss_small.f
-f rtl/sim_macros.f
+incdir+dv/model
+incdir+dv/top
dv/model/grd_model_pkg.sv
dv/top/grd_tb_pkg.sv
