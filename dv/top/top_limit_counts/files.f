-f dv/top/common/common.f
+incdir+dv/top/top_limit_counts
dv/top/top_limit_counts/tb_top_limit_counts.sv
