-f rtl/common.f
-f rtl/assert.f
-f rtl/ctrl.f
rtl/assert/gxa_write_master_chk.sv
dv/unit/write_master/tb_write_master.sv
