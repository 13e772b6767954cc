-f dv/top/common/common.f
+incdir+dv/top/top_masking
dv/top/top_masking/tb_top_masking.sv
