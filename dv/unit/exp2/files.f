-f rtl/common.f
-f rtl/score.f
dv/unit/common/gxa_fp32_real_pkg.sv
dv/unit/exp2/tb_exp2.sv
