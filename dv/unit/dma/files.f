+incdir+dv/model
+incdir+dv/top
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
rtl/host/grd_ring_writer.sv
rtl/host/grd_cmd_reader.sv
rtl/host/grd_dma.sv
dv/model/grd_model_pkg.sv
dv/top/grd_tb_pkg.sv
dv/unit/dma/tb_dma.sv
