-f dv/top/common/common.f
+incdir+dv/top/top_limit_max
dv/top/top_limit_max/tb_top_limit_max.sv
