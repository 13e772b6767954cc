-f rtl/common.f
rtl/assert/gxa_dequant_chk.sv
-f rtl/dequant.f
dv/unit/dequant/tb_dequant.sv
