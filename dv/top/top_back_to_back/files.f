-f dv/top/common/common.f
dv/top/top_back_to_back/tb_top_back_to_back.sv
