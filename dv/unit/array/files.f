rtl/grd_pkg.sv
rtl/frontend/grd_array_pkg.sv
rtl/frontend/grd_array_beam.sv
rtl/frontend/grd_array_lms.sv
rtl/frontend/grd_array_gain.sv
rtl/frontend/grd_array_cov.sv
rtl/frontend/grd_array_regs.sv
rtl/frontend/grd_array.sv
dv/unit/array/tb_array.sv
dv/unit/array/tb_array_small.sv
