rtl/ctrl/gxa_csr.sv
rtl/ctrl/gxa_irq.sv
rtl/ctrl/gxa_ring_ctrl.sv
rtl/ctrl/gxa_completion.sv
rtl/ctrl/gxa_desc_fetch.sv
rtl/ctrl/gxa_desc_check.sv
rtl/ctrl/gxa_write_master.sv
