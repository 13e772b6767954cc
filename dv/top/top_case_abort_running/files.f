-f dv/top/common/common.f
dv/top/top_case_abort_running/tb_top_case_abort_running.sv
