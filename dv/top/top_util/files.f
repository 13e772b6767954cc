-f dv/top/common/common.f
dv/top/top_util/tb_top_util.sv
