-f dv/top/common/common.f
+incdir+dv/top/top_subnormal
dv/top/top_subnormal/tb_top_subnormal.sv
