rtl/seq/gxa_req_arb.sv
rtl/seq/gxa_beat_demux.sv
rtl/seq/gxa_sequencer.sv
