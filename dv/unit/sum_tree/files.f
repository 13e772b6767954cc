-f rtl/common.f
-f rtl/score.f
dv/unit/sum_tree/tb_sum_tree.sv
