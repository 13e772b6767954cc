-f dv/top/common/common.f
dv/top/top_single/tb_top_single.sv
