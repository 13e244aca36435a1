+incdir+dv/model
+incdir+dv/top
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
rtl/meas/grd_meas.sv
dv/model/grd_model_pkg.sv
dv/top/grd_tb_pkg.sv
dv/formal/grd_meas_props.sv
dv/formal/grd_meas_bind.sv
dv/unit/meas/tb_meas.sv
