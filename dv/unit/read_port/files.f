-f rtl/common.f
-f rtl/read.f
rtl/assert/gxa_fifo_chk.sv
rtl/assert/gxa_read_port_chk.sv
dv/unit/read_port/tb_read_port.sv
