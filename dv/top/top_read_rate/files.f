-f dv/top/common/common.f
+incdir+dv/top/top_read_rate
dv/top/top_read_rate/tb_top_read_rate.sv
