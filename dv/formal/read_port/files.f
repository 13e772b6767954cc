gxa_pkg.sv
gxa_rd_req_if.sv
gxa_rd_beat_if.sv
gxa_skid.sv
gxa_fifo.sv
gxa_ram_1r1w.sv
gxa_read_port.sv
gxa_read_port_fv.sv
gxa_read_port_drain_fv.sv
