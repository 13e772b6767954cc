-f dv/top/common/common.f
+incdir+dv/top/top_limit_tokens
dv/top/top_limit_tokens/tb_top_limit_tokens.sv
