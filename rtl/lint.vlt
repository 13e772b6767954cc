`verilator_config
// Package constants are shared by every unit, and no single top uses them all.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gxa_pkg.sv"
// Package helper functions look at only some bits of their arguments.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gxa_pkg.sv"
