-f dv/top/common/common.f
+incdir+dv/top/top_gqa_malformed
dv/top/top_gqa_malformed/tb_top_gqa_malformed.sv
