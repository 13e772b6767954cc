-f dv/top/common/common.f
+incdir+dv/top/top_util
dv/top/top_util/tb_top_util.sv
