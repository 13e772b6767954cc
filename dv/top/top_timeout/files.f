-f dv/top/common/common.f
dv/top/top_timeout/tb_top_timeout.sv
