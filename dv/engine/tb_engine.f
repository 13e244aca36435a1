+incdir+rtl
+incdir+dv/model
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/engine/files.f
-f rtl/sim_macros.f
dv/model/grd_model_pkg.sv
dv/engine/tb_engine_pkg.sv
dv/engine/tb_engine.sv
