-f dv/top/common/common.f
+incdir+dv/top/top_malformed
dv/top/top_malformed/tb_top_malformed.sv
