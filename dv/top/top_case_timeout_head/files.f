-f dv/top/common/common.f
+incdir+dv/top/top_case_timeout_head
dv/top/top_case_timeout_head/tb_top_case_timeout_head.sv
