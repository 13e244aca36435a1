rtl/frontend/grd_array_pkg.sv
rtl/frontend/grd_ingest_wr.sv
rtl/frontend/grd_hist.sv
rtl/frontend/grd_notch_table.sv
rtl/frontend/grd_notch_coef.sv
rtl/frontend/grd_array_beam.sv
rtl/frontend/grd_array_lms.sv
rtl/frontend/grd_array_gain.sv
rtl/frontend/grd_array_cov.sv
rtl/frontend/grd_array_regs.sv
rtl/frontend/grd_array.sv
rtl/frontend/grd_notch.sv
rtl/frontend/grd_ingest_port.sv
rtl/frontend/grd_array_pair.sv
rtl/frontend/grd_ingest_tail.sv
rtl/frontend/grd_ingest.sv
rtl/frontend/grd_sbuf_port.sv
rtl/frontend/grd_sbuf.sv
rtl/frontend/grd_timebase.sv
rtl/frontend/grd_frontend.sv
