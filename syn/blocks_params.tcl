# Strip parameters from the instances of hardened blocks

# Unset every parameter found on a block's instances
# Each name is taken as a regexp match, never parsed as a Tcl list, because
# a name such as \row would become a carriage return.
foreach block $::env(SYNTH_BLACKBOXES) {
  set text [tee -q -s result.string dump t:$block]
  set names [dict create]
  foreach {line name} [regexp -all -inline -line {^\s*parameter\s+(\S+)} $text] {
    dict set names $name 1
  }
  foreach name [dict keys $names] {
    setparam -unset $name t:$block
  }
  puts "blocks_params: [dict size $names] parameters removed from the instances of $block"
}
