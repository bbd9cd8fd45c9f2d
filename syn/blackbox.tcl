# Rakvere-SMT black boxes and parts

package require sha1

# Digest of a module's elaborated body, with the private names numbered afresh
# and the source locations left out. slang gives every instance a module of its
# own (rks_prf_regfile_slice$rks_prf.u_rf_int.g_slice[0].u_slice), and
# instances with equal parameters then get equal digests. A submodule counts
# by its own digest, not by its instance name. Call it on a copy of the
# design, because it renames.
proc body_digest {module} {
  global digests
  if {[info exists digests($module)]} {
    return $digests($module)
  }
  yosys rename -enumerate $module/*
  set text [tee -q -s result.string dump $module]
  set text [regsub -all -line {^\s*attribute \\(src|hdlname) .*$} $text {}]
  set text [string map [list "\\$module\n" "\\MODULE\n"] $text]
  foreach {line child} [regexp -all -inline -line {^\s*cell \\(\S+\$\S+) } $text] {
    set text [string map [list "\\$child " "\\[body_digest $child] "] $text]
  }
  set digests($module) [::sha1::sha1 $text]
  return $digests($module)
}

# Find the parts of a unit run. Every module in RKS_PARTS becomes one part per
# parameter set, named after the module and the digest of its body, such as
# rks_prf_regfile_slice_3f2a91c0. Its instances in the unit all refer to it.
set top $::env(RKS_TOP)
set parts {}
array set count {}
if {$top ne "rks_top"} {
  set found {}
  foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    foreach source $::env(RKS_PARTS) {
      if {[string first "$source\$$top." $module] == 0} {
        lappend found $module $source
      }
    }
  }
  design -push-copy
  foreach {module source} $found {
    set part_of($module) "${source}_[string range [body_digest $module] 0 7]"
  }
  design -pop
  foreach {module source} $found {
    chtype -map $module $part_of($module)
    if {[info exists count($part_of($module))]} {
      yosys delete $module
      incr count($part_of($module))
    } else {
      yosys rename $module $part_of($module)
      set count($part_of($module)) 1
      lappend parts $part_of($module)
    }
  }
}

# Keep only the part in a part run, or make every part a black box in the unit run
if {[info exists ::env(RKS_PART)] && $::env(RKS_PART) ne ""} {
  if {[lsearch -exact $parts $::env(RKS_PART)] < 0} {
    error "part $::env(RKS_PART) not found in $top"
  }
  hierarchy -top $::env(RKS_PART)
} else {
  foreach name $parts {
    blackbox $name
  }
  if {[info exists ::env(RKS_PART_LIST)] && $::env(RKS_PART_LIST) ne ""} {
    set list [open $::env(RKS_PART_LIST) w]
    foreach name $parts {
      puts $list "$name $count($name)"
    }
    close $list
  }
}

# Drop the parameters that slang puts on the black boxes, because the Verilog
# readers of OpenROAD and OpenSTA reject parameters on a cell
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
