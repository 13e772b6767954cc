-f dv/top/common/common.f
dv/top/top_masking/tb_top_masking.sv
