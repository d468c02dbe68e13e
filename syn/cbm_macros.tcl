# Slot macros of the buffer manager

# Place each hard slot's four macros in a row of their own. Rows face each
# other in pairs across two channels, which hold the cells and the pins, and
# the 100 um gaps between the macros of a row carry the buses that cross
# between the channels. Left to the macro placer, the macros ringed the core
# and the cells between them overflowed the global router.
#
# The corridor between slots 1 and 2 carries Metal5 wires from one channel
# to the other above the macro rows. At 20 um it overflowed the global
# router by one track in four cells, so it is 60 um wide.
set gap 100.0
set channel 320.0
set margin 20.0
set corridor 60.0
set core [[ord::get_db_block] getCoreArea]
set x0 [expr {[ord::dbu_to_microns [$core xMin]] + $margin}]
set y0 [expr {[ord::dbu_to_microns [$core yMin]] + $margin}]

foreach inst [[ord::get_db_block] getInsts] {
  set name [string map {\\ {}} [$inst getName]]
  if {![[$inst getMaster] isBlock] || ![regexp {g_slot\[(\d)\]\.u_ram/g_bank\[0\]\.g_lane\[(\d)\]} $name -> slot lane]} {
    continue
  }
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]

  # Slots 0 and 1 face the lower channel, slots 2 and 3 the upper one
  set x [expr {$x0 + $lane * ($width + $gap)}]
  switch $slot {
    0 {set y $y0; set orient MX}
    1 {set y [expr {$y0 + $height + $channel}]; set orient R0}
    2 {set y [expr {$y0 + 2 * $height + $channel + $corridor}]; set orient MX}
    3 {set y [expr {$y0 + 3 * $height + 2 * $channel + $corridor}]; set orient R0}
  }
  $inst setOrient $orient
  $inst setLocation [ord::microns_to_dbu $x] [ord::microns_to_dbu $y]
  $inst setPlacementStatus FIRM
  puts "Placed slot $slot lane $lane at $x $y $orient"
}
