# Rakvere-SMT black boxes and parts

# Find the parts of a unit run. Every instance of a module in RKS_PARTS gets a
# module of its own from slang, such as rks_iq_queue$rks_iq.u_int0, which is
# renamed after its instance (rks_iq_queue_u_int0).
set top $::env(RKS_TOP)
set parts {}
if {$top ne "rks_top"} {
  foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    foreach source $::env(RKS_PARTS) {
      set prefix "$source\$$top."
      if {[string first $prefix $module] == 0} {
        set path [string range $module [string length $prefix] end]
        set name "${source}_[regsub -all {[^A-Za-z0-9_]+} $path _]"
        set name [string trimright $name _]
        chtype -map $module $name
        yosys rename $module $name
        lappend parts $name
      }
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
      puts $list $name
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
