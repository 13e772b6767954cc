-f dv/top/common/common.f
+incdir+dv/top/top_random
dv/top/top_random/tb_top_random.sv
