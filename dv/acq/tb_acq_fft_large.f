+define+ACQ_LARGE
-f dv/acq/tb_acq_fft.f
