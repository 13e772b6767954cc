-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
-f rtl/gather.f
rtl/assert/gxa_gather_chk.sv
dv/unit/gather/tb_gather.sv
