-f dv/top/common/common.f
+incdir+dv/top/top_single
dv/top/top_single/tb_top_single.sv
