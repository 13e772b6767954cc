dv/mem/gxa_axi_mem_pkg.sv
dv/mem/gxa_axi_mem.sv
dv/unit/axi_mem/tb_axi_mem.sv
