-f rtl/common/files.f
-f rtl/sim_macros.f
dv/unit/fifo/tb_fifo_check.sv
dv/unit/fifo/tb_fifo.sv
