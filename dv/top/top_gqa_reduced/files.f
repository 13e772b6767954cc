+define+GXA_REDUCED
-f dv/top/common/common.f
+incdir+dv/top/top_gqa_reduced
dv/top/top_gqa_reduced/tb_top_gqa_reduced.sv
