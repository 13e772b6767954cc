-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
-f rtl/gather.f
rtl/assert/gxa_query_buf_chk.sv
dv/unit/query_buf/tb_query_buf.sv
