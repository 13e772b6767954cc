-f rtl/common.f
-f rtl/assert.f
-f rtl/acc.f
rtl/assert/gxa_normalizer_chk.sv
dv/unit/normalizer/tb_normalizer.sv
