rtl/common/grd_ram_pkg.sv
rtl/common/grd_sync.sv
rtl/common/grd_ram_macro_1rw.sv
rtl/common/grd_ram_macro_1r1w.sv
rtl/common/grd_ram_1rw.sv
rtl/common/grd_ram_1r1w.sv
rtl/common/grd_fifo.sv
rtl/common/grd_async_fifo_link.sv
rtl/common/grd_async_fifo.sv
