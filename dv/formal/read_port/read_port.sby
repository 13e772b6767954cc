[tasks]
bmc
progress

[options]
bmc: mode bmc
bmc: depth 17
progress: mode prove
timeout 300

[engines]
bmc: smtbmc bitwuzla
progress: abc pdr

[script]
bmc: read_slang --top gxa_read_port_fv -f files.f
progress: read_slang --top gxa_read_port_fv -G CheckOrder=0 -f files.f
prep -top gxa_read_port_fv
memory_map
flatten
opt_clean

[files]
dv/formal/read_port/files.f
rtl/common/gxa_pkg.sv
rtl/common/gxa_rd_req_if.sv
rtl/common/gxa_rd_beat_if.sv
rtl/common/gxa_skid.sv
rtl/common/gxa_fifo.sv
rtl/common/gxa_ram_1r1w.sv
rtl/read/gxa_read_port.sv
dv/formal/read_port/gxa_read_port_fv.sv
