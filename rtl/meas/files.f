rtl/meas/grd_meas.sv
rtl/meas/grd_meas_loop.sv
rtl/meas/grd_meas_merge.sv
