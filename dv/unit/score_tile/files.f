-f rtl/common.f
-f rtl/score.f
rtl/acc/gxa_fp32_add.sv
rtl/acc/gxa_fp32_mul.sv
rtl/dequant/gxa_tile_half.sv
rtl/dequant/gxa_tile_buf.sv
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_score_array_chk.sv
dv/unit/score_tile/tb_score_tile.sv
