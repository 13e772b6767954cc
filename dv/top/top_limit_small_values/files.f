-f dv/top/common/common.f
+incdir+dv/top/top_limit_small_values
dv/top/top_limit_small_values/tb_top_limit_small_values.sv
