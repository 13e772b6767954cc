[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20
multiclock off

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --top gxa_read_port_fv -f files.f
prep -top gxa_read_port_fv
memory_map
flatten

[files]
files.f
../../../rtl/common/gxa_pkg.sv
../../../rtl/common/gxa_rd_req_if.sv
../../../rtl/common/gxa_rd_beat_if.sv
../../../rtl/common/gxa_skid.sv
../../../rtl/common/gxa_fifo.sv
../../../rtl/common/gxa_ram_1r1w.sv
../../../rtl/read/gxa_read_port.sv
gxa_read_port_fv.sv
