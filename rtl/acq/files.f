rtl/acq/grd_acq_pkg.sv
rtl/acq/grd_acq_twiddle_rom.sv
rtl/acq/grd_acq_rotation_rom.sv
rtl/acq/grd_acq_delay.sv
rtl/acq/grd_acq_fft_stage.sv
rtl/acq/grd_acq_fft_twiddle.sv
rtl/acq/grd_acq_fft.sv
rtl/acq/grd_acq_regs.sv
rtl/acq/grd_acq_capture.sv
rtl/acq/grd_acq_code.sv
rtl/acq/grd_acq_search.sv
rtl/acq/grd_acq_spectra.sv
rtl/acq/grd_acq_band.sv
rtl/acq/grd_acq_accum.sv
rtl/acq/grd_acq_peak.sv
rtl/acq/grd_acq_finish.sv
rtl/acq/grd_acq.sv
