`verilator_config
// Only the design is measured, so the testbenches and bound checkers carry no
// line or branch points. The user points of the cover file are kept.
coverage_off -file "*dv/*"
coverage_off -file "*/tb_top_all.sv"
coverage_off -file "*rtl/assert/*"
