# Words: top, SDC, Liberty folder, defines and macro Liberty names (comma lists or -), file lists.
lassign $argv top sdc lib_dir defines macros
set inputs [lrange $argv 5 end]

proc expand_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0 || [string match "//*" [lindex $words 0]]} continue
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

read_liberty [lsort [glob -directory $lib_dir asap7sc7p5t_*_RVT_SS_nldm*.lib*]]
if {$macros ne "-"} {
  foreach macro [split $macros ","] {
    read_liberty $lib_dir/$macro.lib
  }
}

set options {}
if {$defines ne "-"} {
  foreach define [split $defines ","] {
    lappend options -define $define
  }
}
read_rtl -top $top {*}$options {*}$sources
read_sdc $sdc
synthesize -effort high -goal speed

report_checks -path_count 3 -format full -digits 1
report_cell_usage
set slack [worst_slack -max]
puts "BLOCK $top worst setup slack [format %.1f $slack] ps"
if {$slack < 0} {
  puts "BLOCK $top misses the clock"
  exit 1
}
