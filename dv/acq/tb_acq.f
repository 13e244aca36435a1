+incdir+rtl
+incdir+dv/model
+incdir+dv/top
+incdir+dv/acq
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
-f rtl/acq/files.f
dv/model/grd_model_pkg.sv
dv/acq/tb_acq.sv
