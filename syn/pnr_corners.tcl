set report_path $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_path w]
puts $handle "design $::env(DESIGN_NAME)"
close $handle

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $report_path a]
    puts $handle "section $corner $delay"
    close $handle
    report_checks -corner $corner -path_delay $delay -group_path_count 1 >> $report_path
  }
}

# ROUTED NETS
# A signal net with two or more pins counts as routed when it has a wire.
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
  incr signal_nets
  if {[$net getWire] ne "NULL"} { incr routed_nets }
}
set handle [open $report_path a]
puts $handle "section nets"
puts $handle "signal nets $signal_nets"
puts $handle "routed nets $routed_nets"
close $handle
