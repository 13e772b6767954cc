-f dv/top/common/common.f
+incdir+dv/top/top_gqa_shapes
dv/top/top_gqa_shapes/tb_top_gqa_shapes.sv
