-f dv/top/common/common.f
+incdir+dv/top/top_shapes
dv/top/top_shapes/tb_top_shapes.sv
