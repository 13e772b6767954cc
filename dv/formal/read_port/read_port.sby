[tasks]
prove_4x4 prove
prove_2x2 prove
prove_2x4 prove
prove_4x2 prove
cover_2x2 cover
drain_2x2 drain
drain_4x4 drain

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
drain: mode prove
drain_2x2: depth 34
drain_4x4: depth 66
~drain_4x4: timeout 600
drain_4x4: timeout 3600

[engines]
smtbmc bitwuzla

[script]
prove_4x4: read_slang --top gxa_read_port_fv -G Lemmas=1 -f files.f
prove_2x2: read_slang --top gxa_read_port_fv -G Ids=2 -G Slots=2 -G Lemmas=1 -f files.f
prove_2x4: read_slang --top gxa_read_port_fv -G Ids=2 -G Slots=4 -G Lemmas=1 -f files.f
prove_4x2: read_slang --top gxa_read_port_fv -G Ids=4 -G Slots=2 -G Lemmas=1 -f files.f
cover_2x2: read_slang --top gxa_read_port_fv -G Ids=2 -G Slots=2 -f files.f
drain_2x2: read_slang --top gxa_read_port_fv -G Ids=2 -G Slots=2 -G Fair=1 -G Lemmas=1 -G CheckDrain=1 -G DrainBound=32 -f files.f
drain_4x4: read_slang --top gxa_read_port_fv -G Fair=1 -G Lemmas=1 -G CheckDrain=1 -G DrainBound=64 -f files.f
prep -top gxa_read_port_fv
memory_map
flatten
# The timer's compare is left free, so a timeout may fire in any cycle that
# the port allows.
cutpoint w:u_dut.over_q
# The drain proof takes the other checks as given, because prove_2x2 proves
# them for every environment and the fair one is a subset.
drain: chformal -assert -assert2assume a:src=gxa_read_port_fv.sv*
opt_clean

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
gxa_read_port_drain_fv.sv
