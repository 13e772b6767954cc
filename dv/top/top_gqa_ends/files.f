-f dv/top/common/common.f
+incdir+dv/top/top_gqa_ends
dv/top/top_gqa_ends/tb_top_gqa_ends.sv
