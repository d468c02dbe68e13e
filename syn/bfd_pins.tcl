# Pin regions of the bit-flipping decoder

# Give every syndrome row a stretch of its own along the edges, the rows
# dealt over all four edges. Left to the pin placer, the syndrome bus lands
# on the edges nearest its flops, and its wires and hold buffers crowd the
# routing layers there.
set row_bits 128
set edges {left top right bottom}
array set edge_rows {}
array set row_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[regexp {^ing_bfd_syn\[([0-9]+)\]$} [$bterm getName] -> bit]} {
    set row [expr {$bit / $row_bits}]
    if {![info exists row_pins($row)]} {
      lappend edge_rows([lindex $edges [expr {$row % [llength $edges]}]]) $row
    }
    lappend row_pins($row) [$bterm getName]
  }
}

# Split each edge evenly among its rows
set die [[ord::get_db_block] getDieArea]
set edge_length [ord::dbu_to_microns [expr {min([$die dx], [$die dy])}]]
foreach edge $edges {
  if {![info exists edge_rows($edge)]} {
    continue
  }
  set rows [lsort -integer $edge_rows($edge)]
  set stretch [expr {$edge_length / [llength $rows]}]
  foreach row $rows {
    set index [lsearch -exact $rows $row]
    set start [format %.2f [expr {$index * $stretch}]]
    set end [format %.2f [expr {($index + 1) * $stretch}]]
    puts "Pins: syndrome row $row on the $edge edge from $start to $end um"
    set_io_pin_constraint -pin_names $row_pins($row) -region $edge:$start-$end
  }
}
