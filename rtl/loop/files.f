rtl/loop/grd_loop_angles_pkg.sv
rtl/loop/grd_loop_log_pkg.sv
rtl/loop/grd_loop_pkg.sv
rtl/loop/grd_loop_regs.sv
rtl/loop/grd_loop_mul.sv
rtl/loop/grd_loop_gain.sv
rtl/loop/grd_loop_cordic.sv
rtl/loop/grd_loop_disc.sv
rtl/loop/grd_loop_div.sv
rtl/loop/grd_loop_carrier.sv
rtl/loop/grd_loop_de.sv
rtl/loop/grd_loop_code.sv
rtl/loop/grd_loop_sync.sv
rtl/loop/grd_loop_lock.sv
rtl/loop/grd_loop_rec_fifo.sv
rtl/loop/grd_loop_admit.sv
rtl/loop/grd_loop_context.sv
rtl/loop/grd_loop_update.sv
rtl/loop/grd_loop.sv
