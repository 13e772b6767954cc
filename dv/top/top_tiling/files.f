-f dv/top/common/common.f
+incdir+dv/top/top_tiling
dv/top/top_tiling/tb_top_tiling.sv
