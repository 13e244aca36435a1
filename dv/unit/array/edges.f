-f rtl/grd_gnss_small.f
-f rtl/sim_macros.f
+incdir+dv/model
dv/model/grd_model_pkg.sv
dv/unit/array/tb_array_edges.sv
dv/unit/array/tb_array_edges_small.sv
