-f dv/top/common/common.f
dv/top/top_tiling/tb_top_tiling.sv
