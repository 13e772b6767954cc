-f rtl/common.f
-f rtl/score.f
dv/unit/score_array/tb_score_array.sv
