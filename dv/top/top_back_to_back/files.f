-f dv/top/common/common.f
+incdir+dv/top/top_back_to_back
dv/top/top_back_to_back/tb_top_back_to_back.sv
