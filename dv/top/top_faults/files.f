-f dv/top/common/common.f
+incdir+dv/top/top_faults
dv/top/top_faults/tb_top_faults.sv
