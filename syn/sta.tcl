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
# The engine's per-pipe units sit in generate blocks below its top instance.
set engine [string match pdl_mc_* $::env(DESIGN_NAME)]
if {$engine} {
  set top_instance u_mc
  set units {u_cmd u_fetch u_band u_filt u_wp u_out u_regs}
} else {
  set top_instance u_rfc
  set units {u_cmp u_pack u_bsch u_pwr u_rc u_loc u_dcmp u_regs}
}
set unit_pattern [string map [list TOP $top_instance] {^TOP[./](?:g_[a-z_]+[^./]*[./])?(u_[a-z]+)[./]}]
foreach unit $units {
  set unit_pins($unit) {}
}
foreach pin [all_registers -data_pins] {
  if {[regexp $unit_pattern [get_full_name $pin] -> unit]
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

# NAMED PATHS
# Each is reported as the worst path of its group, and a missing group fails.
proc named_path {title args} {
  set report [open $::env(REPORT) a]
  puts $report "named path: $title"
  close $report
  if {[catch {report_checks -path_delay max {*}$args -format summary >> $::env(REPORT)} err]} {
    puts stderr "named path '$title': $err"
    exit 1
  }
}
proc matching {objects pattern} {
  set found {}
  foreach object $objects {
    if {[regexp $pattern [get_full_name $object]]} {
      lappend found $object
    }
  }
  return $found
}
if {$engine} {
  named_path "command valid and fields to command ready" -to [get_ports cmd_ready_o]
  named_path "output ready into the pipes" -from [get_ports out_ready_i]
  named_path "read port ready into the fetch units" -from [get_ports rd_req_ready_i*]
  named_path "read answers into the answer queues" -from [get_ports rd_rsp_i*]
} else {
  set rd_ready [get_ports rd_req_ready_o*]
  set wr_ready [get_ports wr_ready_o]
  set counters [matching [all_registers -data_pins] {u_cnt/}]
  set table_rows [matching [all_registers -clock_pins] {u_table/committed_q}]
  set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
  set data_addr [matching [get_pins -of_objects $macros -filter "direction == input"] {u_data/.*addr_in}]
  foreach {name objects} [list rd_ready $rd_ready wr_ready $wr_ready counters $counters \
      table_rows $table_rows data_addr $data_addr] {
    if {[llength $objects] == 0} {
      puts stderr "named path group $name is empty"
      exit 1
    }
  }
  named_path "read port valid and request to ready" -to $rd_ready
  named_path "write port ready" -to $wr_ready
  named_path "request counts into the counters" -to $counters
  named_path "committed-row bitmap to its readers" -from $table_rows
  named_path "cache data address to the macros" -to $data_addr
  named_path "read response ready into the output queues" -from [get_ports rd_rsp_ready_i*]
}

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
