# Lane groups and memories of the check-node unit

# The lane groups stand in two columns along the left and right edges, where
# the pins to the layered decoder are, and turn their memory side inward
# (the right column is mirrored). The eleven memory macros stand in one
# column between them, in pairs whose pins face each other across a short
# channel: the edge-sign macros of the lower four groups at the bottom, those
# of the upper four at the top, and the row-data macros in the middle. Each
# group is then one side channel away from its memories.
set channel 250.0
set pair_channel 150.0
set back_gap 20.0
set margin 20.0

source [file join [file dirname [info script]] macro_plan.tcl]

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

lassign [size_of [dict get $lanes 0]] lane_width lane_height
lassign [size_of [dict get $signs 0]] sign_width sign_height
lassign [size_of [dict get $rows 0]] row_width row_height
set memory_width [expr {max($sign_width, $row_width)}]

# List the memory column from the bottom. A pair is a macro with its pins
# up (MX) below one with its pins down (R0); row-data macro 6 stands alone
# with its pins down. Edge-sign macro k holds the signs of groups 2k and
# 2k+1, so macros 0 and 2 serve the lower groups and 1 and 3 the upper ones.
set stack [list \
  [list sign 0 sign 2] \
  [list row 0 row 1] \
  [list row 2 row 3] \
  [list {} {} row 6] \
  [list row 4 row 5] \
  [list sign 1 sign 3]]

proc macro_of {kind index} {
  global signs rows
  if {$kind eq "sign"} {
    return [dict get $signs $index]
  }
  return [dict get $rows $index]
}

proc height_of {kind} {
  global sign_height row_height
  if {$kind eq "sign"} {
    return $sign_height
  }
  return $row_height
}

# Measure the column, then centre it in the core height
set stack_height [expr {([llength $stack] - 1) * $back_gap}]
foreach pair $stack {
  lassign $pair lower_kind lower_index upper_kind upper_index
  if {$lower_kind ne ""} {
    set stack_height [expr {$stack_height + [height_of $lower_kind]}]
  }
  set stack_height [expr {$stack_height + $pair_channel + [height_of $upper_kind]}]
}
set x_memory [expr {($x0 + $x_end) / 2.0 - $memory_width / 2.0}]
set y [expr {($y0 + $y_end - $stack_height) / 2.0}]
if {$y < $y0} {
  error [format "the memory column needs %.1f um of core height, the core has %.1f" \
    [expr {$stack_height + 2 * $margin}] [expr {$y_end - $y0 + 2 * $margin}]]
}

# Place the memory column
foreach pair $stack {
  lassign $pair lower_kind lower_index upper_kind upper_index
  if {$lower_kind ne ""} {
    set inst [macro_of $lower_kind $lower_index]
    lassign [size_of $inst] width height
    place_macro $inst [expr {$x_memory + ($memory_width - $width) / 2.0}] $y MX
    set y [expr {$y + $height}]
  }
  set y [expr {$y + $pair_channel}]
  set inst [macro_of $upper_kind $upper_index]
  lassign [size_of $inst] width height
  place_macro $inst [expr {$x_memory + ($memory_width - $width) / 2.0}] $y R0
  set y [expr {$y + $height + $back_gap}]
}

# Place the groups, four to a column and spread over the core height
set group_gap [expr {($y_end - $y0 - 4 * $lane_height) / 3.0}]
set x_right [expr {$x_end - $lane_width}]
for {set index 0} {$index < 4} {incr index} {
  set y [expr {$y0 + $index * ($lane_height + $group_gap)}]
  place_macro [dict get $lanes $index] $x0 $y R0
  place_macro [dict get $lanes [expr {$index + 4}]] $x_right $y MY
}

# Check that the core holds the plan
set side_channel [expr {$x_memory - $x0 - $lane_width}]
puts [format "Macro plan: side channels %.1f um, memory column %.1f um of %.1f um,\
  group gaps %.1f um" $side_channel $stack_height [expr {$y_end - $y0}] $group_gap]
if {$side_channel < $channel || $group_gap < 0.0} {
  error "the core is too small for the macro plan"
}
