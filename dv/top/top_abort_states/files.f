-f dv/top/common/common.f
dv/top/top_abort_states/tb_top_abort_states.sv
