-f dv/top/common/common.f
dv/top/top_corners/tb_top_corners.sv
