# The units are synthesized alone at their default parameters, and the timer's netlist reader takes
# no parameter list, so the parameters of every unit instance are dropped.
foreach unit $::env(SYNTH_BLACKBOXES) {
  set cells [tee -q -s result.string dump t:$unit]
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $cells] {
    lappend names $name
  }
  set unset_args {}
  foreach name [lsort -unique $names] {
    lappend unset_args -unset $name
  }
  if {[llength $unset_args] > 0} {
    setparam {*}$unset_args t:$unit
  }
}
