# Input-to-output logic paths of a layout block

yosys -import

set block $::env(TKN_BLOCK)
set blackboxes $::env(TKN_BLACKBOXES)
set result_file $::env(TKN_OUT)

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

# Follow each input to the outputs it reaches. A path is a plain wire when
# no cell lies both after the input and before the output; any other path
# crosses the block through logic and fails.
set out [open $result_file w]
set paths 0
set wires 0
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
    set between [tee -q -s result.string select -list i:$input i:$input#* %u %co* \
      o:$output o:$output#* %u %ci* %i t:* %i]
    if {[string trim $between] eq ""} {
      incr wires
      puts $out "$block: $input -> $output (wire)"
    } else {
      incr paths
      puts $out "$block: $input -> $output (logic)"
    }
  }
}
puts $out [format "elab-blocks %s: %d input-to-output logic paths, %d wires: %s" \
  $block $paths $wires [expr {$paths == 0 ? "PASS" : "FAIL"}]]
close $out
