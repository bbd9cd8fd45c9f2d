# Rakvere-SMT slack per corner and unrouted nets

# Write the worst slack and the total negative slack of every corner for setup
# and hold in picoseconds, from the parasitics that the final report has just read
set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $delay]
    set total [sta::total_negative_slack -scene $corner $delay]
    puts $report [format "corner %s %s_ws_ps %.1f" $corner $check $worst]
    puts $report [format "corner %s %s_tns_ps %.1f" $corner $check $total]
  }
}

# Count the signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"
close $report
