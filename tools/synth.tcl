# Words: top, output folder, SDC, defines (comma list or "-"), then file lists
# and sources. LIBERTY, MACRO_LIBERTY, DONT_USE and THREADS come from tools/synth.sh.
lassign $argv top out_dir sdc defines
set inputs [lrange $argv 4 end]

proc expand_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0 || [string match "//*" [lindex $words 0]] ||
        [string match "#*" [lindex $words 0]]} {
      continue
    }
    if {[lindex $words 0] eq "-f"} {
      lappend files {*}[expand_list [lindex $words 1]]
    } else {
      lappend files [lindex $words 0]
    }
  }
  close $handle
  return $files
}

set sources {}
foreach input $inputs {
  if {[string match "*.f" $input]} {
    lappend sources {*}[expand_list $input]
  } else {
    lappend sources $input
  }
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit
# (ps); the macro libraries are in ns.
read_liberty -dont_use $env(DONT_USE) $env(LIBERTY)
if {[info exists env(MACRO_LIBERTY)] && $env(MACRO_LIBERTY) ne ""} {
  read_liberty $env(MACRO_LIBERTY)
}

# DESIGN
set options {}
if {$defines ne "-"} {
  foreach define [split $defines ","] {
    lappend options -define $define
  }
}
# Modules named in SYNTH_KEEP_MODULES are built once and placed at each
# instance. The full-size value accumulator has 1,024 lanes, and built flat it
# ran out of memory on a 24 GiB machine.
if {[info exists env(SYNTH_KEEP_MODULES)] && $env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP_MODULES)
}
read_rtl -top $top -ignore_assertions {*}$options {*}$sources

# Registers keep the polarity of the RTL so that the equivalence check can
# pair them, and sync resets get a gate where an X could survive them.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_reset_gates -where_needed
set_thread_count $env(THREADS)

read_sdc $sdc
file mkdir $out_dir/stages
# SYNTH_EFFORT can lower the effort for the full-size engine, where high effort
# takes about five times as long as medium for some 2.5% in period x area.
set effort high
if {[info exists env(SYNTH_EFFORT)] && $env(SYNTH_EFFORT) ne ""} {
  set effort $env(SYNTH_EFFORT)
}
# SYNTH_AIM below 1 builds for that share of the period, so the slack reported
# at the full period is the margin held in reserve.
if {[info exists env(SYNTH_AIM)] && $env(SYNTH_AIM) ne ""} {
  set_layout_estimate -figures [list aim $env(SYNTH_AIM)]
}
synthesize -effort $effort -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 20 -format end -digits 1 > $out_dir/endpoints.rpt
report_checks -path_count 10 -slack_max 0 -format full -digits 1 > $out_dir/failing.rpt
report_checks -path_count 1 -format full -digits 1 > $out_dir/worst.rpt
write_netlist $out_dir/$top.v

set slack [worst_slack -max]
set registers [llength [all_registers -cells]]
set cells [llength [get_cells *]]
puts "SYNTH $top cells $cells registers $registers worst setup slack [format %.1f $slack] ps"
