-f rtl/common.f
-f rtl/assert.f
-f rtl/gather.f
rtl/assert/gxa_gather_chk.sv
dv/unit/gather/tb_gather.sv
