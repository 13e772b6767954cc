+incdir+dv/unit/common
-f rtl/common.f
-f rtl/score.f
rtl/acc/gxa_fp32_add.sv
rtl/acc/gxa_fp32_mul.sv
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_score_array_chk.sv
rtl/assert/gxa_softmax_chk.sv
dv/unit/common/gxa_fp32_real_pkg.sv
