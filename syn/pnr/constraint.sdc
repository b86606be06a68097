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

# A neighbouring unit launches and captures on the same clock. The maximum
# delays give it a fifth of the period, as the synthesis runs do. The minimum
# input delay is a neighbour's fastest clock-to-output and wire, and the
# minimum output delay its shortest path from the port to a flop less that
# flop's hold time.
set inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk $inputs
set_input_delay -min 60 -clock clk $inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 30 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
