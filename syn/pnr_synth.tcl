# Rakvere-SMT slack of the synthesized netlist

# Write the worst and total negative setup and hold slack of every corner in
# picoseconds, before the floorplan step resizes anything, with ideal clocks,
# no wire and the same port budgets as the layout that follows
set report [open [file join $::env(REPORTS_DIR) 1_corners.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $delay]
    set total [sta::total_negative_slack -scene $corner $delay]
    puts $report [format "corner %s %s_ws_ps %.1f" $corner $check $worst]
    puts $report [format "corner %s %s_tns_ps %.1f" $corner $check $total]
  }
}
close $report
