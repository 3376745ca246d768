# SIGN-OFF FIGURES PER CORNER
# Runs at the end of the flow's final report, after the routed parasitics
# are read, and adds the figures that make pnr checks.
set report [open $::env(REPORTS_DIR)/6_pdl_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s worst slack: %.1f ps" $corner $check $worst]
    puts $report [format "%s %s total negative slack: %.1f ps" $corner $check $total]
  }
}

# A signal net with more than one pin and no wire is unrouted
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "signal nets: $nets"
puts $report "unrouted signal nets: $unrouted"
close $report
