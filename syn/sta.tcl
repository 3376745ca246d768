# LOAD
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

proc ps {seconds} {
  return [format "%.1f" [sta::time_sta_ui $seconds]]
}

# SUMMARY
# No parasitics are loaded, so nets carry pin capacitance only.
set report [open $::env(REPORT) a]
puts $report "corner: WC (slow), clock period 3000 ps, no wire parasitics"
puts $report "setup WNS: [ps [sta::worst_slack_cmd max]] ps"
puts $report "setup TNS: [ps [sta::total_negative_slack_cmd max]] ps"
puts $report "setup failing endpoints: [sta::endpoint_violation_count max]"
puts $report "hold WNS: [ps [sta::worst_slack_cmd min]] ps"
puts $report "hold TNS: [ps [sta::total_negative_slack_cmd min]] ps"
puts $report "hold failing endpoints: [sta::endpoint_violation_count min]"
puts $report ""
close $report

# WORST REGISTER-TO-REGISTER PATHS
set report [open $::env(REPORT) a]
puts $report "worst register-to-register setup paths"
close $report
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -format summary >> $::env(REPORT)

# WORST SETUP PATH PER UNIT
set units {u_cmp u_pack u_bsch u_pwr u_rc u_loc u_dcmp u_regs}
foreach unit $units {
  set unit_pins($unit) {}
}
foreach pin [all_registers -data_pins] {
  if {[regexp {^u_rfc[./](u_[a-z]+)[./]} [get_full_name $pin] -> unit]
      && [info exists unit_pins($unit)]} {
    lappend unit_pins($unit) $pin
  }
}
foreach unit $units {
  set report [open $::env(REPORT) a]
  puts $report "worst setup path into $unit ([llength $unit_pins($unit)] register data pins)"
  close $report
  if {[llength $unit_pins($unit)] > 0} {
    report_checks -path_delay max -to $unit_pins($unit) -format summary >> $::env(REPORT)
  }
}
set report [open $::env(REPORT) a]
puts $report "worst setup path to an output port"
close $report
report_checks -path_delay max -to [all_outputs] -format summary >> $::env(REPORT)

# WORST PATHS IN FULL
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(PATHS)
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {fanout cap slew} -digits 1 >> $::env(PATHS)
foreach unit $units {
  if {[llength $unit_pins($unit)] > 0} {
    report_checks -path_delay max -to $unit_pins($unit) -fields {fanout cap slew} \
      -digits 1 >> $::env(PATHS)
  }
}
