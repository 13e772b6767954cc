-f dv/top/common/common.f
dv/top/top_faults/tb_top_faults.sv
