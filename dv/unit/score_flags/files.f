-f dv/unit/common/score_chain.f
dv/unit/score_flags/tb_score_flags.sv
