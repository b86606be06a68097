# Minimum input delay of the layout blocks against the neighbour model in
# neighbour.v, with the smallest cells and no wire; run with sta from the
# repository root
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib
}
read_verilog syn/pnr/neighbour.v
link_design ev_pnr_neighbour
create_clock -name clk -period 2500 [get_ports clk_i]
set_propagated_clock [all_clocks]
set_output_delay -min 0 -clock clk [get_ports q_o]

# Earliest change of q_o after the clock edge at clk_i, per corner
foreach corner {WC BC} {
  report_checks -path_delay min -corner $corner -to [get_ports q_o] -format full_clock_expanded
  set arrival($corner) [sta::format_time [sta::worst_slack_scene [sta::find_scene $corner] min] 1]
  puts "neighbour clock to output at $corner: $arrival($corner) ps"
}

# The constraint file's figure serves both corners, so it must not exceed BC
set sdc [read [open syn/pnr/constraint.sdc]]
if {![regexp {set_input_delay -min ([0-9.]+)} $sdc -> budget]} {
  puts "budget: FAIL, no minimum input delay in syn/pnr/constraint.sdc"
  exit 1
}
if {$budget > $arrival(BC)} {
  puts "budget: FAIL, minimum input delay $budget ps exceeds $arrival(BC) ps at BC"
  exit 1
}
puts "budget: PASS, minimum input delay $budget ps, $arrival(BC) ps at BC"
