-f dv/top/common/common.f
+incdir+dv/top/top_cpl_full
dv/top/top_cpl_full/tb_top_cpl_full.sv
