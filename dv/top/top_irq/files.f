-f dv/top/common/common.f
+incdir+dv/top/top_irq
dv/top/top_irq/tb_top_irq.sv
