# Synthesis and timing of one slice at the ASAP7 slow corner.
# Words: top, output folder, SDC, Liberty folder, then the source files.
lassign $argv top out_dir sdc lib_dir
set sources [lrange $argv 4 end]

set libs [lsort [glob -directory $lib_dir asap7sc7p5t_*_RVT_SS_nldm*.lib*]]
read_liberty $libs
read_rtl -top $top {*}$sources
read_sdc $sdc
synthesize -effort high -goal speed

report_results
report_checks -path_count 3 -format full -digits 1
report_cell_usage
set slack [worst_slack -max]
puts "SLICE $top worst setup slack [format %.1f $slack] ps"
write_verilog $out_dir/$top.v
if {$slack < 0} {
  puts "SLICE $top misses the clock"
  exit 1
}
