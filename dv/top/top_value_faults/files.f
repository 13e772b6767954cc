-f dv/top/common/common.f
+incdir+dv/top/top_value_faults
dv/top/top_value_faults/tb_top_value_faults.sv
