-f rtl/common.f
rtl/assert/gxa_tile_buf_chk.sv
-f rtl/dequant.f
dv/unit/tile_buf/tb_tile_buf.sv
