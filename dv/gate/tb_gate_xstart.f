rtl/grd_pkg.sv
-f rtl/sim_macros.f
dv/gate/tb_gate_xstart.sv
