-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
-f rtl/ctrl.f
rtl/assert/gxa_desc_fetch_chk.sv
dv/unit/desc_fetch/tb_desc_fetch.sv
