rtl/engine/grd_engine_pkg.sv
rtl/engine/grd_pass_setup_rate.sv
rtl/engine/grd_pass_setup_phase.sv
rtl/engine/grd_pass_setup_epoch.sv
rtl/engine/grd_pass_setup.sv
rtl/engine/grd_code_window.sv
rtl/engine/grd_nco.sv
rtl/engine/grd_dump_detect.sv
rtl/engine/grd_replica.sv
rtl/engine/grd_correlator.sv
rtl/engine/grd_engine.sv
rtl/engine/grd_code_ram.sv
