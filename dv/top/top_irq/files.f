-f dv/top/common/common.f
dv/top/top_irq/tb_top_irq.sv
