# BLOCK PARAMETERS
# A block is a Liberty cell, which takes no parameters, and the netlist
# reader of OpenROAD cannot parse the ones that the RTL instances carry.
foreach block $::env(BLOCKS) {
  set cells [tee -q -s result.string dump */t:$block]
  foreach {- name} [regexp -all -inline {parameter \\(\S+)} $cells] {
    setparam -unset $name */t:$block
  }
}
