-f dv/top/common/common.f
dv/top/top_write_error/tb_top_write_error.sv
