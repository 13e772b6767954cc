rtl/assert/gxa_handshake_chk.sv
rtl/assert/gxa_fifo_chk.sv
rtl/assert/gxa_csr_chk.sv
rtl/assert/gxa_completion_chk.sv
rtl/assert/gxa_desc_fetch_chk.sv
rtl/assert/gxa_desc_check_chk.sv
rtl/assert/gxa_write_master_chk.sv
rtl/assert/gxa_gather_chk.sv
rtl/assert/gxa_query_buf_chk.sv
rtl/assert/gxa_value_acc_chk.sv
rtl/assert/gxa_normalizer_chk.sv
rtl/assert/gxa_sequencer_chk.sv
rtl/assert/gxa_beat_demux_chk.sv
rtl/assert/gxa_dequant_chk.sv
rtl/assert/gxa_tile_buf_chk.sv
rtl/assert/gxa_read_port_chk.sv
rtl/assert/gxa_score_array_chk.sv
rtl/assert/gxa_softmax_chk.sv
rtl/assert/gxa_completion_order_chk.sv
rtl/assert/gxa_ring_ctrl_chk.sv
