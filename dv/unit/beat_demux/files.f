-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_beat_demux_chk.sv
-f rtl/seq.f
dv/unit/beat_demux/tb_beat_demux.sv
