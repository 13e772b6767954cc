-f dv/top/common/common.f
+incdir+dv/top/top_limit_heads
dv/top/top_limit_heads/tb_top_limit_heads.sv
