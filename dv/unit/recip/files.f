-f rtl/common.f
-f rtl/acc.f
dv/unit/common/gxa_fp32_real_pkg.sv
dv/unit/recip/tb_recip.sv
