rtl/score/gxa_csa_tree.sv
rtl/score/gxa_sum_tree.sv
rtl/score/gxa_exp2.sv
rtl/score/gxa_score_array.sv
rtl/score/gxa_softmax.sv
