-f dv/top/common/common.f
+incdir+dv/top/top_gqa_reads
dv/top/top_gqa_reads/tb_top_gqa_reads.sv
