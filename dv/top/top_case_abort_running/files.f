-f dv/top/common/common.f
+incdir+dv/top/top_case_abort_running
dv/top/top_case_abort_running/tb_top_case_abort_running.sv
