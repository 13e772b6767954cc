-f dv/top/common/common.f
+incdir+dv/top/top_gqa_copy
dv/top/top_gqa_copy/tb_top_gqa_copy.sv
