# Rakvere-SMT post-synthesis timing

set reports $::env(RKS_REPORTS)

# Read both corners and the netlists
define_corners wc bc
foreach lib $::env(RKS_WC_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(RKS_BC_LIBS) {
  read_liberty -corner bc $lib
}
foreach netlist $::env(RKS_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(RKS_TOP)
read_sdc $::env(RKS_SDC)

# Skip recovery and removal until layout, because the reset net has no buffer tree yet
set sta_recovery_removal_checks_enabled 0

# Check constraints, loops and unclocked flops
puts "sta: checking constraints"
check_setup -verbose > $reports/check_setup.rpt

# Worst and total negative slack over both corners
puts "sta: timing summaries"
report_worst_slack -max -digits 1 > $reports/summary.rpt
report_tns -max -digits 1 >> $reports/summary.rpt
report_worst_slack -min -digits 1 >> $reports/summary.rpt
report_tns -min -digits 1 >> $reports/summary.rpt

# Ten worst setup endpoints at the slow corner, and the full reports of the worst five
puts "sta: setup paths"
report_checks -path_delay max -scenes wc -group_path_count 10 -endpoint_path_count 1 \
  -format summary > $reports/setup_worst10.rpt
report_checks -path_delay max -scenes wc -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/setup_paths.rpt

# Hold at the fast corner
puts "sta: hold paths"
report_checks -path_delay min -scenes bc -group_path_count 10 -endpoint_path_count 1 \
  -format summary > $reports/hold_worst10.rpt
report_checks -path_delay min -scenes bc -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/hold_paths.rpt

# List violating endpoints
report_check_types -max_delay -violators -format end > $reports/setup_violators.rpt
report_check_types -min_delay -violators -format end > $reports/hold_violators.rpt
puts "sta: done"
