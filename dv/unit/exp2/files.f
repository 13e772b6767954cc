-f rtl/common.f
-f rtl/score.f
dv/unit/exp2/tb_exp2.sv
