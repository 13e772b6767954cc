-f rtl/common.f
-f rtl/acc.f
dv/unit/fp32_arith/fp32_ref.c
dv/unit/fp32_arith/tb_fp32_arith.sv
