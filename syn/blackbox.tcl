# OpenROAD's netlist reader takes no parameters on an instance, so the units
# left as black boxes lose theirs. The unit netlists are made from the module
# defaults, which the default build passes unchanged.
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  set boxes [lmap box $::env(SYNTH_BLACKBOXES) { string cat t:$box }]
  set names [dict create]
  foreach line [split [tee -q -s result.string dump {*}$boxes] "\n"] {
    if { [regexp {^\s*parameter \\(\S+)} $line -> name] } {
      dict set names $name 1
    }
  }
  foreach name [dict keys $names] {
    setparam -unset $name {*}$boxes
  }
}
