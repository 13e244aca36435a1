rtl/meas/grd_meas.sv
rtl/meas/grd_meas_loop.sv
