-f dv/top/common/common.f
+incdir+dv/top/top_case_query_drain
dv/top/top_case_query_drain/tb_top_case_query_drain.sv
