-f rtl/common.f
-f rtl/ctrl.f
rtl/assert/gxa_completion_chk.sv
rtl/assert/gxa_completion_order_chk.sv
rtl/assert/gxa_ring_ctrl_chk.sv
dv/unit/completion/tb_completion.sv
