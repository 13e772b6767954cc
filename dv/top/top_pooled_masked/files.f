-f dv/top/common/common.f
+incdir+dv/top/top_pooled_masked
dv/top/top_pooled_masked/tb_top_pooled_masked.sv
