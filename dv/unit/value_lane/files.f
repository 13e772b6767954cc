-f rtl/common.f
-f rtl/acc.f
dv/unit/common/gxa_fp32_real_pkg.sv
dv/unit/fp32_arith/fp32_ref.c
dv/unit/value_lane/tb_value_lane.sv
