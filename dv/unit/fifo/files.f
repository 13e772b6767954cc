-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
dv/unit/fifo/tb_fifo.sv
