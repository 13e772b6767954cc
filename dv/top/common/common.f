-f rtl/gxa.f
-f rtl/assert.f
dv/mem/gxa_axi_mem_pkg.sv
dv/mem/gxa_axi_mem.sv
dv/model/gxa_ref_pkg.sv
dv/model/gxa_ref.c
dv/top/common/gxa_tb_pkg.sv
+incdir+dv/top/common
