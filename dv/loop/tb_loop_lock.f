+define+LOOP_ENGINES=4
+define+LOOP_CHANNELS=96
+incdir+rtl
+incdir+dv/model
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/loop/files.f
-f rtl/sim_macros.f
dv/model/grd_model_pkg.sv
dv/loop/tb_loop_lock.sv
