# Lane groups and memories of the check-node unit

# The lane groups stand in two rows along the bottom and top edges, where
# the pins to the layered decoder are, and turn their memory side inward.
# Each row also holds the two edge-sign macros of its groups, with their pins
# facing the same channel. The seven row-data macros sit back to back in
# the middle, between the two channels, with their pins facing the channels.
# The 8:1 row-data multiplexer and the wires between the channels go round
# them on either side.
set gap 30.0
set channel 250.0
set margin 20.0
set back_gap 20.0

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

# Find the macros by role
set lanes [dict create]
set signs [dict create]
set rows [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {g_group\[(\d+)\]\.u_lanes} $name -> index]} {
    dict set lanes $index $inst
  } elseif {[regexp {u_sign_ram.*g_lane\[(\d+)\]} $name -> index]} {
    dict set signs $index $inst
  } elseif {[regexp {u_row_ram.*g_lane\[(\d+)\]} $name -> index]} {
    dict set rows $index $inst
  } else {
    error "no place for macro $name"
  }
}
if {[dict size $lanes] != 8 || [dict size $signs] != 4 || [dict size $rows] != 7} {
  error "expected 8 lane groups, 4 edge-sign and 7 row-data macros, found\
    [dict size $lanes], [dict size $signs] and [dict size $rows]"
}

proc size_of {inst} {
  set master [$inst getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}
lassign [size_of [dict get $lanes 0]] lane_width lane_height
lassign [size_of [dict get $signs 0]] sign_width sign_height
lassign [size_of [dict get $rows 0]] row_width row_height
set band [expr {max($lane_height, $sign_height)}]

# Place one macro and report it
proc place_macro {inst x y orient} {
  set x [snap $x 0.48]
  set y [snap $y 3.78]
  $inst setOrient $orient
  $inst setLocation [ord::microns_to_dbu $x] [ord::microns_to_dbu $y]
  $inst setPlacementStatus FIRM
  puts [format "Placed %s at %.2f %.2f %s" [string map {\\ {}} [$inst getName]] $x $y $orient]
}

# Fill one edge row: groups 2k and 2k+1, their two sign macros, then the
# next two groups. A bottom row keeps its memory side up (lane groups R0,
# sign pins up by MX); a top row is mirrored.
proc place_band {first_group first_sign y bottom} {
  global lanes signs gap x0 band lane_width lane_height sign_width sign_height
  set x $x0
  set order [list lane [expr {$first_group}] lane [expr {$first_group + 1}] \
    sign [expr {$first_sign}] sign [expr {$first_sign + 1}] \
    lane [expr {$first_group + 2}] lane [expr {$first_group + 3}]]
  foreach {kind index} $order {
    if {$kind eq "lane"} {
      if {$bottom} {
        place_macro [dict get $lanes $index] $x [expr {$y + $band - $lane_height}] R0
      } else {
        place_macro [dict get $lanes $index] $x $y MX
      }
      set x [expr {$x + $lane_width + $gap}]
    } else {
      if {$bottom} {
        place_macro [dict get $signs $index] $x [expr {$y + $band - $sign_height}] MX
      } else {
        place_macro [dict get $signs $index] $x $y R0
      }
      set x [expr {$x + $sign_width + $gap}]
    }
  }
  return [expr {$x - $gap}]
}

set band_end [place_band 0 0 $y0 1]
set y_row [expr {$y0 + $band + $channel}]
set y_top [expr {$y_row + 2 * $row_height + $back_gap + $channel}]
place_band 4 2 $y_top 0

# Centre the row-data macros: four face the lower channel, three the upper
set row_span [expr {4 * $row_width + 3 * $gap}]
set x_row [expr {($x0 + $band_end - $row_span) / 2.0}]
for {set index 0} {$index < 7} {incr index} {
  if {$index < 4} {
    place_macro [dict get $rows $index] [expr {$x_row + $index * ($row_width + $gap)}] $y_row R0
  } else {
    set x [expr {$x_row + ($index - 4 + 0.5) * ($row_width + $gap)}]
    place_macro [dict get $rows $index] $x [expr {$y_row + $row_height + $back_gap}] MX
  }
}

# Check that the core holds the plan
set need_x [expr {$band_end + $margin}]
set need_y [expr {$y_top + $band + $margin}]
puts [format "Macro plan needs a core to %.1f x %.1f, core ends at %.1f x %.1f" \
  $need_x $need_y [expr {$x_end + $margin}] [expr {$y_end + $margin}]]
if {$band_end > $x_end || $y_top + $band > $y_end} {
  error "the core is too small for the macro plan"
}
