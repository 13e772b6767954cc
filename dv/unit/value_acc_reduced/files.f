+define+GXA_REDUCED
+incdir+dv/unit/common
-f rtl/common.f
rtl/assert/gxa_fifo_chk.sv
-f rtl/acc.f
rtl/assert/gxa_value_acc_chk.sv
dv/unit/common/gxa_fp32_real_pkg.sv
dv/unit/value_acc/tb_value_acc.sv
dv/unit/value_acc_reduced/tb_value_acc_reduced.sv
