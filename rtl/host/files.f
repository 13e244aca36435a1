rtl/host/grd_irq.sv
rtl/host/grd_regs_global.sv
rtl/host/grd_regs_port.sv
rtl/host/grd_regs_ring.sv
rtl/host/grd_regs_forward.sv
rtl/host/grd_regs.sv
rtl/host/grd_host.sv
rtl/host/grd_ring_writer.sv
rtl/host/grd_cmd_reader.sv
rtl/host/grd_cmd_src.sv
rtl/host/grd_dma.sv
