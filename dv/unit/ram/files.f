-f rtl/common/files.f
-f rtl/sim_macros.f
dv/unit/ram/tb_ram_1rw_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
