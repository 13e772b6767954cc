-f dv/top/common/common.f
dv/top/top_shapes/tb_top_shapes.sv
