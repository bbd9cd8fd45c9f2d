# Rakvere-SMT black-box clean-up

# Drop the parameters that slang puts on the unit black boxes, because the
# Verilog readers of OpenROAD and OpenSTA reject parameters on a cell
set names {}
foreach line [split [tee -q -s result.string dump t:rks_*] "\n"] {
  if {[regexp {^\s*parameter \\(\S+)} $line -> name]} {
    lappend names $name
  }
}
set unset {}
foreach name [lsort -unique $names] {
  lappend unset -unset $name
}
if {[llength $unset] > 0} {
  setparam {*}$unset t:rks_*
}
