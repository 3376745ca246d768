source [file join [file dirname $::env(SDC_FILE)] constraint.sdc]

# PORT DELAYS OF A UNIT
# Inside the block every input of a laid-out unit is launched, and every output
# captured, by a flop of a neighbouring unit on the same clock tree. The port
# delays are therefore taken from the clock pin of one of the unit's own flops
# (the first by name), so that after clock tree synthesis an input arrives one
# insertion delay plus in_min or in_max after the edge, and an output is
# required one insertion delay plus the period less out_max after it, as in
# the block. Taken from the ideal edge, every bit of the wide input buses
# needs its own chain of hold buffers, and a path from a flop to an output
# loses one insertion delay that the capturing flop in the block gains.
set flops [dict create]
foreach cell [all_registers -edge_triggered] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    dict set flops [get_full_name $cell] $cell
  }
}
set reference [dict get $flops [lindex [lsort [dict keys $flops]] 0]]
foreach pin [get_pins -of_objects $reference] {
  if {[get_property $pin lib_pin_name] eq "CLK"} {
    set_input_delay -clock clk -max $in_max -reference_pin $pin $inputs
    set_input_delay -clock clk -min $in_min -reference_pin $pin $inputs
    set_output_delay -clock clk -max $out_max -reference_pin $pin [all_outputs]
    set_output_delay -clock clk -min $out_min -reference_pin $pin [all_outputs]
  }
}
