+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/sim_macros.f
rtl/engine/grd_code_ram.sv
dv/unit/code_ram/tb_code_ram_check.sv
dv/unit/code_ram/tb_code_ram.sv
