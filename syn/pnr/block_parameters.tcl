# Parameters off the macro instances
#
# slang keeps the parameters of a black box on its instances, and the layout
# tools' netlist reader stops at them. A block run takes the same parameters,
# so the instances don't need them.
foreach module $::env(SYNTH_BLACKBOXES) {
  set names {}
  foreach {match name} [regexp -all -inline {parameter \\(\S+)} [tee -q -s result.string dump t:$module]] {
    dict set names $name 1
  }
  foreach name [dict keys $names] {
    setparam -unset $name t:$module
  }
}
