-f dv/top/common/common.f
+incdir+dv/top/top_case_query_prefetch
dv/top/top_case_query_prefetch/tb_top_case_query_prefetch.sv
