# Pin regions of the bit-flipping decoder

# Deal the syndrome rows over the four edges. Left to the pin placer, the
# whole syndrome bus lands on the edge nearest its flops, and its wires and
# hold buffers fill the horizontal layers of that strip.
set row_bits 128
set edges {left top right bottom}
array set edge_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[regexp {^ing_bfd_syn\[([0-9]+)\]$} [$bterm getName] -> bit]} {
    set edge [lindex $edges [expr {($bit / $row_bits) % [llength $edges]}]]
    lappend edge_pins($edge) [$bterm getName]
  }
}

# Hold each share to its own edge
foreach edge $edges {
  if {[info exists edge_pins($edge)]} {
    puts "Pins: [llength $edge_pins($edge)] syndrome pins on the $edge edge"
    set_io_pin_constraint -pin_names $edge_pins($edge) -region $edge:*
  }
}
