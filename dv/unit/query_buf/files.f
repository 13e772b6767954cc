-f rtl/common.f
-f rtl/assert.f
-f rtl/gather.f
rtl/assert/gxa_query_buf_chk.sv
dv/unit/query_buf/tb_query_buf.sv
