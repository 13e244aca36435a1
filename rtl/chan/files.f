rtl/chan/grd_ctx_store.sv
rtl/chan/grd_cfg_store.sv
rtl/chan/grd_vtrk.sv
rtl/chan/grd_sched.sv
rtl/chan/grd_chan.sv
