# RESULTS_DIR, REPORTS_DIR, DESIGN_NAME, WC_LIB_FILES and BC_LIB_FILES come
# from the environment. Times are in ps.
set top $env(DESIGN_NAME)
set results $env(RESULTS_DIR)
set failures {}

read_db $results/6_final.odb

# TIMING AT BOTH CORNERS
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_sdc $results/6_final.sdc
if {[file exists $results/6_final.spef]} {
  read_spef $results/6_final.spef
} else {
  lappend failures "no extracted parasitics"
}
set_propagated_clock [all_clocks]

foreach corner {WC BC} {
  foreach check {max min} {
    set slack [worst_slack -corner $corner -$check]
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    puts "SIGNOFF $top $corner worst $name slack [format %.1f $slack] ps"
    if {$slack < 0} {
      lappend failures "$name slack at $corner"
      report_checks -corner $corner -path_delay $check -group_path_count 10 \
        -format end -slack_max 0
      report_checks -corner $corner -path_delay $check -digits 1
    }
  }
}

# ROUTING
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "SIGNOFF $top nets $signal_nets unrouted $unrouted"
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}

# The router lists every violation it leaves in its DRC report.
set drc_report $env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts "SIGNOFF $top router DRC violations $violations"
  if {$violations > 0} {
    lappend failures "router DRC"
  }
} else {
  lappend failures "no router DRC report"
}

set instances [llength [[ord::get_db_block] getInsts]]
puts "SIGNOFF $top instances $instances"
if {[llength $failures] == 0} {
  puts "SIGNOFF $top PASS"
} else {
  puts "SIGNOFF $top FAIL: [join $failures {, }]"
}
