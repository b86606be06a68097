# Slow-corner timing of the synthesized ev_fma at 2.5 ns; run with sta from the repository root
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Outputs go to FMA_SYN_DIR, by default build/fma/syn
if {[info exists ::env(FMA_SYN_DIR)]} {
  set out_dir $::env(FMA_SYN_DIR)
} else {
  set out_dir build/fma/syn
}
file mkdir $out_dir
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $out_dir/$group.lib
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_verilog $out_dir/ev_fma_netlist.v
link_design ev_fma

# Library time unit is 1 ps; reset is left out until it is buffered in layout
create_clock -name clk -period 2500 [get_ports clk_i]
set data_inputs [lsearch -all -inline -not [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
set_load 1.0 [all_outputs]

report_checks -path_delay max -format full -digits 1

# Worst path into the registers that close each stage
foreach {stage pattern} {1 *_q2* 2 *_q3* 3 *_q4* 4 *_q5* 5 out_*} {
  puts "stage $stage"
  report_checks -path_delay max -format end -digits 1 -to [get_pins -hierarchical $pattern/D]
}
report_worst_slack -max -digits 1
report_tns -digits 1
