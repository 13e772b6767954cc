-f dv/top/common/common.f
dv/top/top_case_timeout_head/tb_top_case_timeout_head.sv
