rtl/common/gxa_pkg.sv
rtl/common/gxa_rd_req_if.sv
rtl/common/gxa_rd_beat_if.sv
rtl/common/gxa_fill_if.sv
rtl/common/gxa_tile_wr_if.sv
rtl/common/gxa_tile_rd_if.sv
rtl/common/gxa_ticket_if.sv
rtl/common/gxa_query_rd_if.sv
rtl/common/gxa_score_if.sv
rtl/common/gxa_prob_if.sv
rtl/common/gxa_drain_if.sv
rtl/common/gxa_out_if.sv
rtl/common/gxa_record_if.sv
rtl/common/gxa_job_if.sv
rtl/common/gxa_result_if.sv
rtl/common/gxa_fifo.sv
rtl/common/gxa_skid.sv
rtl/common/gxa_ram_1rw.sv
rtl/common/gxa_ram_1r1w.sv
