-f dv/top/common/common.f
+incdir+dv/top/top_timeout
dv/top/top_timeout/tb_top_timeout.sv
