# Helpers of the hand macro plans

# Read the core less the plan's margin on every side
set block [ord::get_db_block]
set core [$block getCoreArea]
set x0 [expr {[ord::dbu_to_microns [$core xMin]] + $margin}]
set y0 [expr {[ord::dbu_to_microns [$core yMin]] + $margin}]
set x_end [expr {[ord::dbu_to_microns [$core xMax]] - $margin}]
set y_end [expr {[ord::dbu_to_microns [$core yMax]] - $margin}]

# Snap to the placement site, so that rows and tracks line up beside macros
proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

proc size_of {inst} {
  set master [$inst getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

# Place one macro and report it
proc place_macro {inst x y orient} {
  set x [snap $x 0.48]
  set y [snap $y 3.78]
  $inst setOrient $orient
  $inst setLocation [ord::microns_to_dbu $x] [ord::microns_to_dbu $y]
  $inst setPlacementStatus FIRM
  puts [format "Placed %s at %.2f %.2f %s" [string map {\\ {}} [$inst getName]] $x $y $orient]
}
