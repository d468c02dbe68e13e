# Memories and check-node unit of the layered decoder

# The check-node unit stands at the bottom in the middle, with its pins on
# its left and right edges, lanes 0 to 63 on the left and 64 to 127 on the
# right, each group of 16 a quarter of the height up. Each side channel holds
# the variable lanes of its half, and beyond it a column of the V2C macros
# of the same lanes, in lane order from the bottom, pins up. The V2C read
# data drives the write signs of the check lanes at 7.25 ns, so each macro
# sits level with the lanes it holds. The APP memory, whose words the two
# shifters spread over every lane, lies in a band across the top: one slice
# to a column, rows in back-to-back pairs whose pins face a channel, and the
# block pins on the top edge above it.
set side_channel 450.0
set top_channel 300.0
set pair_channel 250.0
set back_gap 20.0
set margin 20.0

source [file join [file dirname [info script]] macro_plan.tcl]

# Find the macros by role
set app [dict create]
set v2c [dict create]
set cnu ""
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[$master getName] eq "tkn_cnu"} {
    set cnu $inst
  } elseif {[regexp {g_slice\[(\d+)\]\.u_slice.*g_lane\[(\d+)\]} $name -> slice lane]} {
    dict set app $slice $lane $inst
  } elseif {[regexp {u_v2c.*g_lane\[(\d+)\]} $name -> lane]} {
    dict set v2c $lane $inst
  } else {
    error "no place for macro $name"
  }
}
set slices [dict size $app]
set app_rows [dict size [dict get $app 0]]
set v2c_count [dict size $v2c]
if {$cnu eq "" || $slices != 7 || $app_rows != 4 || $v2c_count != 28} {
  error "expected the check-node unit, 7 APP slices of 4 macros and 28 V2C macros, found\
    [expr {$cnu ne ""}], $slices slices of $app_rows and $v2c_count"
}

lassign [size_of $cnu] cnu_width cnu_height
lassign [size_of [dict get $app 0 0]] app_width app_height
lassign [size_of [dict get $v2c 0]] v2c_width v2c_height

# Check that the core holds the plan
set need_width [expr {max(2 * ($v2c_width + $side_channel) + $cnu_width, $slices * $app_width)}]
set band_height [expr {$app_rows * $app_height + 2 * $back_gap + 2 * $pair_channel}]
set need_height [expr {$cnu_height + $top_channel + $band_height}]
puts [format "Macro plan: %.1f x %.1f um of a core of %.1f x %.1f um" \
  [expr {$need_width + 2 * $margin}] [expr {$need_height + 2 * $margin}] \
  [expr {$x_end - $x0 + 2 * $margin}] [expr {$y_end - $y0 + 2 * $margin}]]
if {$need_width > $x_end - $x0 || $need_height > $y_end - $y0} {
  error "the core is too small for the macro plan"
}

# Place the check-node unit
set x_cnu [expr {($x0 + $x_end - $cnu_width) / 2.0}]
place_macro $cnu $x_cnu $y0 R0

# Place the V2C columns level with their lanes
set half [expr {$v2c_count / 2}]
set v2c_pitch [expr {($cnu_height - $v2c_height) / ($half - 1)}]
for {set index 0} {$index < $half} {incr index} {
  set y [expr {$y0 + $index * $v2c_pitch}]
  place_macro [dict get $v2c $index] $x0 $y MX
  place_macro [dict get $v2c [expr {$index + $half}]] [expr {$x_end - $v2c_width}] $y MX
}

# Place the APP band, one slice to a column
set column_gap [expr {($x_end - $x0 - $slices * $app_width) / ($slices - 1)}]
set y_band [expr {$y0 + $cnu_height + $top_channel}]
for {set row 0} {$row < $app_rows} {incr row} {
  set pair [expr {$row / 2}]
  set y [expr {$y_band + $row * $app_height + $pair * ($back_gap + $pair_channel)}]
  if {$row % 2 == 0} {
    set orient R0
  } else {
    set orient MX
    set y [expr {$y + $back_gap}]
  }
  for {set slice 0} {$slice < $slices} {incr slice} {
    place_macro [dict get $app $slice $row] [expr {$x0 + $slice * ($app_width + $column_gap)}] $y $orient
  }
}
puts [format "Macro plan: side channels %.1f um, APP column gaps %.1f um, V2C gaps %.1f um" \
  [expr {$x_cnu - $x0 - $v2c_width}] $column_gap [expr {$v2c_pitch - $v2c_height}]]
