-f dv/top/common/common.f
dv/top/top_malformed/tb_top_malformed.sv
