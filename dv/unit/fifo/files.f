-f rtl/common.f
-f rtl/assert.f
dv/unit/fifo/tb_fifo.sv
