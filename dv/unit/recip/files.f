-f rtl/common.f
-f rtl/acc.f
dv/unit/recip/tb_recip.sv
