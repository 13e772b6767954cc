-f dv/top/common/common.f
+incdir+dv/top/top_corners
dv/top/top_corners/tb_top_corners.sv
