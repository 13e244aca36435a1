rtl/chan/grd_chan_pkg.sv
rtl/chan/grd_ctx_store.sv
rtl/chan/grd_cfg_store.sv
rtl/chan/grd_vtrk.sv
rtl/chan/grd_sched_pick.sv
rtl/chan/grd_sched_build.sv
rtl/chan/grd_sched_tokens.sv
rtl/chan/grd_sched.sv
rtl/chan/grd_chan.sv
