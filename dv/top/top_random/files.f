-f dv/top/common/common.f
dv/top/top_random/tb_top_random.sv
