+incdir+rtl
rtl/grd_pkg.sv
-f rtl/common/files.f
-f rtl/frontend/files.f
-f rtl/engine/files.f
-f rtl/chan/files.f
-f rtl/loop/files.f
-f rtl/acq/files.f
-f rtl/host/files.f
-f rtl/meas/files.f
-f rtl/top/files.f
rtl/top/grd_gnss_small.sv
