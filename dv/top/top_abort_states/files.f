-f dv/top/common/common.f
+incdir+dv/top/top_abort_states
dv/top/top_abort_states/tb_top_abort_states.sv
