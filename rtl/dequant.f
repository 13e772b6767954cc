rtl/dequant/gxa_scale_buf.sv
rtl/dequant/gxa_dequant.sv
rtl/dequant/gxa_tile_half.sv
rtl/dequant/gxa_tile_buf.sv
