-f dv/unit/common/score_chain.f
dv/unit/softmax_pool/tb_softmax_pool.sv
