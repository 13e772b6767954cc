-f dv/top/common/common.f
+incdir+dv/top/top_stray
dv/top/top_stray/tb_top_stray.sv
