# BLACK BOXES
# A child left as a black box keeps the parameters of its RTL module, and the
# netlist reader of OpenROAD cannot parse an instance with parameters. They are
# removed, which holds because every parent passes its children their default
# values in the default build.
foreach child $::env(SYNTH_BLACKBOXES) {
  set names {}
  foreach line [split [tee -q -s result.string dump t:$child] "\n"] {
    if { [regexp {^\s*parameter\s+(?:signed\s+)?\\(\S+)} $line -> name] } {
      lappend names $name
    }
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$child
  }
}
