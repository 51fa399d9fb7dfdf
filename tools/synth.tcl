set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
file mkdir $out

# FILE LIST
# Takes the subset of file-list syntax used in rtl/*.f: sources, -f and +incdir+.
proc read_list {path sources_var includes_var} {
  upvar $sources_var sources $includes_var includes
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i] sources includes
    } elseif {[string match {+incdir+*} $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_list $::env(SYNTH_LIST) sources includes

# LIBRARIES
# Standard cells go first because the first library read sets the time unit (ps).
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
set_dont_use -quiet $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

# DESIGN
# Under SYNTH_KEEP=1 logic is still optimised across module borders, and the cells are then
# grouped into their modules, so the reports count each unit apart at no cost in timing.
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) eq "1"} {
  set_keep_hierarchy -all -across
}
set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach name $::env(SYNTH_DEFINES) {
  lappend rtl_options -define $name
}

# Parameters of the top, one name=value a word
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting [regexp -all -inline {\S+} $::env(SYNTH_PARAMETERS)] {
    lappend rtl_options -parameter $setting
  }
}
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)

# The stages folder holds the hints with which the equivalence check pairs our netlist with the RTL
synthesize -stages $out/stages

# RESULTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 1000000 -format end > $out/endpoints.rpt

# WORST PATH OF EACH UNIT
# The endpoint list is sorted by slack, so the first endpoint named under a unit instance is that
# unit's worst. Brackets in a register name become single-character wildcards for get_pins.
set handle [open $out/endpoints.rpt r]
set worst [dict create]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack} $line -> pin]} { continue }
  set unit [lindex [split $pin ./] 0]
  if {![string match {u_*} $unit] || $unit eq $pin} { set unit $top }
  if {![dict exists $worst $unit]} { dict set worst $unit $pin }
}
close $handle

file mkdir $out/unit_paths
set report [open $out/unit_paths.rpt w]
foreach unit [lsort [dict keys $worst]] {
  set pattern [string map {[ ? ] ?} [dict get $worst $unit]]
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} { set pins [get_ports -quiet $pattern] }
  report_checks -to $pins > $out/unit_paths/$unit.rpt
  set handle [open $out/unit_paths/$unit.rpt r]
  puts $report "Unit $unit"
  puts $report [read $handle]
  close $handle
}
close $report
report_cell_usage > $out/cells.rpt
