-f dv/top/common/common.f
dv/top/top_cpl_full/tb_top_cpl_full.sv
