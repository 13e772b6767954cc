[tasks]
prove_size1 prove size1
prove_size2 prove size2
prove_size3 prove size3
cover_size1 cover size1
cover_size2 cover size2

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
size1: read_slang -G CplSizeLog2=1 -F sources.f
size2: read_slang -G CplSizeLog2=2 -F sources.f
size3: read_slang -G CplSizeLog2=3 -F sources.f
prep -top gxa_completion_formal

[file sources.f]
--top gxa_completion_formal
gxa_pkg.sv
gxa_result_if.sv
gxa_record_if.sv
gxa_ring_ctrl.sv
gxa_completion.sv
gxa_completion_formal.sv

[files]
../../../rtl/common/gxa_pkg.sv
../../../rtl/common/gxa_result_if.sv
../../../rtl/common/gxa_record_if.sv
../../../rtl/ctrl/gxa_ring_ctrl.sv
../../../rtl/ctrl/gxa_completion.sv
gxa_completion_formal.sv
