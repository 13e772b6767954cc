# Slice synthesis that also reports the worst path between two groups of
# registers. Words: top, output folder, SDC, Liberty folder, start cells,
# end cells (glob patterns), then the source files.
set path_from [lindex $argv 4]
set path_to [lindex $argv 5]
set argv [lreplace $argv 4 5]
source [file join [file dirname [info script]] synth_slice.tcl]
report_checks -from [get_cells $path_from] -to [get_cells $path_to] -format full -digits 1
