+incdir+dv/unit/common
-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
-f rtl/acc.f
rtl/assert/gxa_normalizer_chk.sv
dv/unit/common/gxa_fp32_real_pkg.sv
dv/unit/normalizer/tb_normalizer.sv
