-f dv/top/common/common.f
+incdir+dv/top/top_write_error
dv/top/top_write_error/tb_top_write_error.sv
