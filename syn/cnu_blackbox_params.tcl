# Black-box cells without parameters

# The front end puts every parameter of a black-box module, its local ones
# included, on each instance, and the netlist reader of OpenROAD cannot parse
# a parameter list on an instance. Remove them. The abstract is laid out at
# the defaults, and an instance of another width would not link to its pins.
foreach box $::env(SYNTH_BLACKBOXES) {
  # Collect the parameter names of its instances
  set names {}
  foreach {line name} [regexp -all -inline {parameter \\(\S+)} [tee -q -s result.string dump t:$box]] {
    if {$name ni $names} {
      lappend names $name
    }
  }

  # Drop them
  foreach name $names {
    setparam -unset $name t:$box
  }
  puts "Removed [llength $names] parameters from the instances of $box"
}
