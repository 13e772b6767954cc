-f rtl/common.f
-f rtl/assert.f
-f rtl/ctrl.f
rtl/assert/gxa_desc_fetch_chk.sv
dv/unit/desc_fetch/tb_desc_fetch.sv
