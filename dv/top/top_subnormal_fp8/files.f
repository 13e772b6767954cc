-f dv/top/common/common.f
+incdir+dv/top/top_subnormal_fp8
+incdir+dv/top/top_subnormal
dv/top/top_subnormal_fp8/tb_top_subnormal_fp8.sv
