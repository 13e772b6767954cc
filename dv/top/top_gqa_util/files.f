-f dv/top/common/common.f
+incdir+dv/top/top_gqa_util
dv/top/top_gqa_util/tb_top_gqa_util.sv
