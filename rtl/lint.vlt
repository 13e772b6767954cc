`verilator_config
// Package constants are shared by every unit, and no single top uses them all.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gxa_pkg.sv"
// Package helper functions look at only some bits of their arguments.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gxa_pkg.sv"
// A unit linted on its own has no peer on its interfaces, so the far side of each is undriven or unloaded.
lint_off -rule UNDRIVEN -file "*rtl/common/gxa_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gxa_*_if.sv"
// The gather modules take the whole job descriptor from the sequencer and read only their own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gather/gxa_gather_*.sv" -match "*job_desc*"
// The gather package is shared by the gather and the query buffer, and neither uses all of it.
lint_off -rule UNUSEDPARAM -file "*rtl/gather/gxa_gather_pkg.sv"
// The RAM wrappers read their macro choice only when the ASAP7 macros are compiled in.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gxa_ram_*.sv" -match "*UseMacro*"
// The read port ends a burst at the beat counted from ARLEN; RLAST is checked by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/read/gxa_read_port.sv" -match "*m_axi_rlast*"
// Each unit reads only the descriptor fields of its own step from the job broadcast.
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/*.sv" -match "*job_desc*"
// Room in the drain FIFO is reserved when a fold is issued, so in_ready is only
// checked by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/gxa_value_acc.sv" -match "*fifo_in_ready*"
// The score array takes the job descriptor whole and uses only its mode, head dimension, score scale, bias enable
// and pass heads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/score/gxa_score_array.sv" -match "*'job_desc'*"
// ReadLatency states the tile read timing, and each reader builds it into its own pipeline.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gxa_tile_rd_if.sv" -match "*ReadLatency*"
// The softmax takes the job descriptor whole and uses only its mode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/score/gxa_softmax.sv" -match "*'job_desc'*"
