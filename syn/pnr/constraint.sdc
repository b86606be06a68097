# Block constraints at 400 MHz, shared by every layout block (times in ps)
# The flow reads the synthesis target of ABC from the clk_period line
set clk_period 2500
# The joins of lane outputs have no clock port, so their ports are timed
# against a virtual clock of the same period
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk_i]
} else {
  create_clock -name clk -period $clk_period
}

# A neighbouring block launches and captures on the same clock. The maximum
# delays give it a fifth of the period, as the synthesis runs do. The minimum
# output delay is a neighbour's shortest path from the port to a flop less that
# flop's hold time.
#
# The minimum input delay is the earliest a neighbour's flop can change our
# input, with the clock reaching both blocks' clock ports together. The
# neighbour's clock passes at least the root and one leaf buffer of its own
# tree, and its output leaves through the port buffer that the flow places.
# With the smallest cells and no wire (syn/pnr/neighbour.v, checked by make
# hold-budget) that is 64.7 ps at BC and 132.8 ps at WC. One figure serves both
# corners, so we take the BC one, rounded down, and the WC hold check is about
# 70 ps stricter than needed.
set inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk $inputs
set_input_delay -min 60 -clock clk $inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 30 -clock clk [all_outputs]

# Ports of a delay pair take the pair's figure. The flow names the pairs file
# and the unit whose ports these are, because the flow reads a copy of this file.
source $::env(PORT_BUDGET_FILE)
foreach port $inputs {
  set pair [port_pair $::env(PORT_BUDGET_MODULE) input [get_name $port]]
  if {$pair ne ""} {
    set_input_delay -max [lindex $pair 5] -clock clk $port
  }
}
foreach port [all_outputs] {
  set pair [port_pair $::env(PORT_BUDGET_MODULE) output [get_name $port]]
  if {$pair ne ""} {
    set_output_delay -max [lindex $pair 2] -clock clk $port
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
