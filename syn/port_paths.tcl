# Input-to-output logic paths of a layout block

yosys -import

set block $::env(TKN_BLOCK)
set blackboxes $::env(TKN_BLACKBOXES)
set result_file $::env(TKN_OUT)

# Read the kept paths from the architecture document. Each row of the table
# names a block, its inputs and its outputs, with the reason beside them. A
# cell may list several ports, and every input of a row is kept to every
# output of that row.
set kept [dict create]
set doc [open $::env(TKN_KEPT_DOC)]
set in_table 0
set row {}
proc keep_row {row} {
  global kept
  if {[llength $row] < 3} {
    return
  }
  foreach input [split [lindex $row 1] ","] {
    foreach output [split [lindex $row 2] ","] {
      dict set kept [join [list [lindex $row 0] [string trim $input] [string trim $output]]] 1
    }
  }
}
foreach line [split [read $doc] "\n"] {
  if {[string match "*list-table:: Kept input-to-output paths*" $line]} {
    set in_table 1
    continue
  }
  if {!$in_table} continue
  if {[regexp {^\S} $line]} {
    break
  }
  if {[regexp {^\s+\* - (.*)$} $line -> cell]} {
    keep_row $row
    set row [list [string map {`` ""} [string trim $cell]]]
  } elseif {[regexp {^\s+- (.*)$} $line -> cell]} {
    lappend row [string map {`` ""} [string trim $cell]]
  }
}
keep_row $row
close $doc
if {!$in_table} {
  error "no table of kept input-to-output paths in $::env(TKN_KEPT_DOC)"
}

# Read the times at which ports settle from the constraints. A port that is
# not in the budget table settles at the input delay, 30% of the period.
set sdc [open $::env(TKN_SDC)]
set sdc_text [read $sdc]
close $sdc
if {![regexp {set clk_period ([0-9.]+)} $sdc_text -> clk_period]
    || ![regexp {set settle_budget \{([^\}]*)\}} $sdc_text -> settle_budget]} {
  error "no clock period or settle budget table in $::env(TKN_SDC)"
}
set default_settle [expr {0.3 * $clk_period}]
proc settle_time {port} {
  global settle_budget default_settle
  if {[dict exists $settle_budget $port]} {
    return [dict get $settle_budget $port]
  }
  return $default_settle
}

# Elaborate the simulation view of the block. A black box needs the
# hierarchy kept until it is marked.
set hierarchy {}
if {$blackboxes ne ""} {
  set hierarchy --keep-hierarchy
}
yosys read_slang -f $::env(TKN_FILE_LIST) --top $block {*}$hierarchy
yosys hierarchy -top $block
foreach box $blackboxes {
  yosys blackbox $box*
}
yosys proc
yosys setattr -mod -unset keep_hierarchy *
yosys setattr -unset keep_hierarchy */t:*
yosys flatten
yosys hierarchy -top $block
yosys opt_clean

# Map the bitwise cells to gates and split every net into bits, so that a
# path is followed bit by bit. Arithmetic, shifters and wide multiplexers
# stay whole, which can only add paths.
yosys simplemap
yosys opt_clean
yosys splitnets -ports -format #

# Cut at flops, latches, RAM write ports, synchronous RAM read ports and
# black boxes. A black box is checked as a block of its own.
set cut_cells {}
foreach cell [split [string trim [tee -q -s result.string select -list t:\$memrd_v2]] "\n"] {
  if {$cell eq ""} continue
  set name [string range $cell [expr {[string first / $cell] + 1}] end]
  if {[rtlil::get_param -uint $block $name CLK_ENABLE]} {
    lappend cut_cells $cell
  }
}
foreach box $blackboxes {
  lappend cut_cells t:$box*
}
yosys delete t:\$*dff* t:\$_*DFF* t:\$_*DLATCH* t:\$_SR_* t:\$memwr* t:\$meminit* {*}$cut_cells

# Collect the input port names, bits merged
set inputs {}
foreach wire [split [string trim [tee -q -s result.string select -list i:*]] "\n"] {
  set name [string range $wire [expr {[string first / $wire] + 1}] end]
  regsub {#[0-9]+$} $name {} name
  if {$name ne "clk" && $name ni $inputs} {
    lappend inputs $name
  }
}
puts "elab-blocks $block: following [llength $inputs] inputs"

# Follow each input to the outputs it reaches
set out [open $result_file w]
set paths 0
set unkept 0
foreach input $inputs {
  set reached {}
  foreach wire [split [string trim [tee -q -s result.string \
      select -list i:$input i:$input#* %u %co* o:* %i]] "\n"] {
    if {$wire eq ""} continue
    set name [string range $wire [expr {[string first / $wire] + 1}] end]
    regsub {#[0-9]+$} $name {} name
    if {$name ni $reached} {
      lappend reached $name
    }
  }
  foreach output [lsort $reached] {
    incr paths
    if {[dict exists $kept "$block $input $output"]} {
      set budget [expr {[settle_time $output] - [settle_time $input]}]
      if {$budget > 0.0} {
        set note [format "kept, %.2f ns" $budget]
      } else {
        set note [format "kept, but settles %.2f ns after its input" $budget]
        incr unkept
      }
    } else {
      set note "not kept"
      incr unkept
    }
    puts $out "$block: $input -> $output ($note)"
  }
}

# Name kept paths that no longer exist, so that the table can be trimmed
foreach key [dict keys $kept] {
  lassign $key kept_block kept_input kept_output
  if {$kept_block eq $block} {
    set found [tee -q -s result.string select -list i:$kept_input i:$kept_input#* %u %co* \
      o:$kept_output o:$kept_output#* %u %i]
    if {[string trim $found] eq ""} {
      puts $out "$block: $kept_input -> $kept_output (kept in the table, not found)"
    }
  }
}
puts $out [format "elab-blocks %s: %d input-to-output logic paths, %d not kept or without budget: %s" \
  $block $paths $unkept [expr {$unkept == 0 ? "PASS" : "FAIL"}]]
close $out
