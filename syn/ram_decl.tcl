# Declared RAM sizes

yosys -import

# Elaborate the simulation view, where every RAM wrapper holds one array
set params {}
foreach param $::env(TKN_PARAMS) {
  lappend params -G $param
}
read_slang -f $::env(TKN_FILE_LIST) --top $::env(TKN_TOP) --keep-hierarchy {*}$params
hierarchy -top $::env(TKN_TOP)
memory_collect

# List every array with its depth and width
set out [open $::env(TKN_OUT) w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  set split_at [string first / $path]
  set module [string range $path 0 [expr {$split_at - 1}]]
  set array [string range $path [expr {$split_at + 1}] end]
  set depth [rtlil::get_param -uint $module $array SIZE]
  set width [rtlil::get_param -uint $module $array WIDTH]
  puts $out "TKN_DECL $module $array $depth $width"
}
close $out
