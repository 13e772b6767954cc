-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
-f rtl/ctrl.f
rtl/assert/gxa_write_master_chk.sv
dv/unit/write_master/tb_write_master.sv
