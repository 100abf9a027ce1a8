# Port reference of the unit layout

# Return the clock pin of the first edge-triggered standard-cell flop in
# name order
proc clock_reference_pin {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match "*DFFH*" [get_property $cell ref_name]]} {
      dict set names [get_full_name $pin] $pin
    }
  }
  if {[dict size $names] == 0} {
    error "clock reference: the unit has no flop"
  }
  return [dict get $names [lindex [lsort [dict keys $names]] 0]]
}
