# Rakvere-SMT timing constraints

# ASAP7 Liberty units are picoseconds
set clk_period 2500
set clk_port   clk_i
set rst_port   rst_ni

create_clock -name clk -period $clk_period [get_ports $clk_port]

# Leave margin for jitter and for the skew the clock tree will add
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

# Data ports
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port]]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs [get_ports $rst_port]]
set data_outputs [all_outputs]

# Unit layout runs (make pnr) take each port's maximum delay from the linked
# timing of the layout build, written by syn/budget.tcl. The neighbours' flops
# sit behind the same clock tree as this unit's, so port delays count from the
# clock at the unit's first flop by name, not from the ideal edge. After clock
# tree synthesis that pin carries the unit's own insertion delay at each
# corner, as a neighbour's flop would in the whole block. A run with no flop
# counts from the ideal edge.
set budget ""
if {[info exists ::env(RKS_BUDGET_SDC)]} {
  set budget $::env(RKS_BUDGET_SDC)
}
set port_reference {}
if {$budget ne ""} {
  set reference_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend reference_pins [get_full_name $pin]
    }
  }
  if {[llength $reference_pins] > 0} {
    set port_reference [list -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]]
  }
}

# Split the cycle at every port: the block's neighbours get 40% on each side,
# and two units meeting at a port get half each, so that the unit runs of the
# two sides of a cross-unit path add up to one period. The linked top-level
# run times those paths end to end.
if {[current_design] eq "rks_top"} {
  set port_budget [expr {0.40 * $clk_period}]
} else {
  set port_budget [expr {0.50 * $clk_period}]
}
set_input_delay  -max $port_budget -clock clk {*}$port_reference $data_inputs
set_output_delay -max $port_budget -clock clk {*}$port_reference $data_outputs

# Assume a fast-corner clock-to-output of 20 ps and no wire for hold
set_input_delay -min 20 -clock clk {*}$port_reference $data_inputs
# Hold at the neighbour's capturing flop, taken as 10 ps with no wire
set_output_delay -min -10 -clock clk {*}$port_reference $data_outputs

# Reset deassertion comes from the integrator's synchronizer placed beside the block
set_input_delay -max [expr {0.10 * $clk_period}] -clock clk {*}$port_reference [get_ports $rst_port]
set_input_delay -min 20 -clock clk {*}$port_reference [get_ports $rst_port]

# Drive and load like a neighbour's flop and gate input
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $rst_port]
set_load 1.0 $data_outputs

# Unit runs: the RN0 pick leaves rks_disp with no flop and ends in the last
# map-read mux level of rks_rename (and at flops in rks_free and rks_alloc).
# Give rks_disp 60% and the receivers 40%, because the pick enters only the
# last mux level on the rks_rename side. The two sides add up to one period.
set pick_split [expr {0.60 * $clk_period}]
set pick_out [get_ports -quiet pick_o*]
set pick_in  [get_ports -quiet pick_i*]
if {[llength $pick_out] > 0} {
  set_output_delay -max [expr {$clk_period - $pick_split}] -clock clk {*}$port_reference $pick_out
}
if {[llength $pick_in] > 0} {
  set_input_delay -max $pick_split -clock clk {*}$port_reference $pick_in
}

# Unit runs: the rename buffers drive their needs straight from flops, so give
# rks_rename 15% and rks_disp the rest. Admission and the pick in rks_disp then
# have 45% of the RN0 cycle, between the needs and the pick split.
set need_split [expr {0.15 * $clk_period}]
set need_out [get_ports -quiet rb_need_o*]
set need_in  [get_ports -quiet rb_need_i*]
if {[llength $need_out] > 0} {
  set_output_delay -max [expr {$clk_period - $need_split}] -clock clk {*}$port_reference $need_out
}
if {[llength $need_in] > 0} {
  set_input_delay -max $need_split -clock clk {*}$port_reference $need_in
}

# Replace the splits above by the budgets of a unit layout run
if {$budget ne ""} {
  source $budget
}
