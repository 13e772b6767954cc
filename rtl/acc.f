rtl/acc/gxa_fp_pkg.sv
rtl/acc/gxa_fp32_add.sv
rtl/acc/gxa_fp32_mul.sv
rtl/acc/gxa_value_lane.sv
rtl/acc/gxa_value_acc.sv
rtl/acc/gxa_recip.sv
rtl/acc/gxa_normalizer.sv
