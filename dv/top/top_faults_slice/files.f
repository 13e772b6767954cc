-f dv/top/common/common.f
+incdir+dv/top/top_faults_slice
dv/top/top_faults_slice/tb_top_faults_slice.sv
