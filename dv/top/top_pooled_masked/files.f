-f dv/top/common/common.f
dv/top/top_pooled_masked/tb_top_pooled_masked.sv
