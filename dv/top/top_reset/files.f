-f dv/top/common/common.f
+incdir+dv/top/top_reset
dv/top/top_reset/tb_top_reset.sv
