-f dv/top/common/common.f
dv/top/top_reset/tb_top_reset.sv
