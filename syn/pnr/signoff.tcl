# Final figures for the layout check, run after the flow's own final report

set reports $::env(REPORTS_DIR)

# Worst path of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 1 -format end \
    > $reports/6_signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 -format end \
    > $reports/6_signoff_${corner}_hold.rpt
}

# Unrouted nets
# A signal net that joins two or more pins and has no wire was left open by
# the router, which the DRC count does not show.
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $reports/6_signoff_nets.rpt w]
puts $handle "signal_nets $nets"
puts $handle "unrouted_nets $unrouted"
close $handle
