-f rtl/common.f
-f rtl/score.f
dv/unit/softmax/tb_softmax.sv
