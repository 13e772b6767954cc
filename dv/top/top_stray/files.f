-f dv/top/common/common.f
dv/top/top_stray/tb_top_stray.sv
