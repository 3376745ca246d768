source [file join [file dirname $::env(SDC_FILE)] constraint.sdc]

# MINIMUM INPUT DELAY OF A UNIT
# Inside the block every input of a laid-out unit is launched by a flop of a
# neighbouring unit on the same clock tree. The minimum input delay is
# therefore taken from the clock pin of one of the unit's own flops (the first
# by name), so that after clock tree synthesis an input arrives one insertion
# delay plus in_min after the edge, as it does in the block. Taken from the
# ideal edge, every bit of the wide input buses needs its own chain of hold
# buffers.
set flops [dict create]
foreach cell [all_registers -edge_triggered] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    dict set flops [get_full_name $cell] $cell
  }
}
set reference [dict get $flops [lindex [lsort [dict keys $flops]] 0]]
foreach pin [get_pins -of_objects $reference] {
  if {[get_property $pin lib_pin_name] eq "CLK"} {
    set_input_delay -clock clk -min $in_min -reference_pin $pin $inputs
  }
}
