-f rtl/common.f
rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
rtl/assert/gxa_sequencer_chk.sv
-f rtl/seq.f
dv/unit/sequencer/tb_sequencer.sv
