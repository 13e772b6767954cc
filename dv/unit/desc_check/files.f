-f rtl/common.f
-f rtl/ctrl.f
rtl/assert/gxa_desc_check_chk.sv
dv/unit/desc_check/tb_desc_check.sv
