-f rtl/common.f
-f rtl/assert.f
-f rtl/seq.f
dv/unit/beat_demux/tb_beat_demux.sv
