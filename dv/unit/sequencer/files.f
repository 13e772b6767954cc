-f rtl/common.f
-f rtl/assert.f
-f rtl/seq.f
dv/unit/sequencer/tb_sequencer.sv
