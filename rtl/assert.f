rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
