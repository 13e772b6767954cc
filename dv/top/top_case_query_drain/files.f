-f dv/top/common/common.f
dv/top/top_case_query_drain/tb_top_case_query_drain.sv
