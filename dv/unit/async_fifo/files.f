-f rtl/common/files.f
dv/unit/async_fifo/tb_async_fifo.sv
