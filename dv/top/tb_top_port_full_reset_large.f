+define+GRD_TOP_LARGE
-f rtl/grd_gnss_large.f
-f rtl/sim_macros.f
+incdir+dv/model
+incdir+dv/top
dv/model/grd_model_pkg.sv
dv/top/grd_tb_pkg.sv
dv/top/tb_top_port_full_reset.sv
