# Slow-corner timing of the synthesized netlist at 2.5 ns, before placement
set top $::env(SYN_TOP)
set out_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $out_dir/$group.lib
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty $lib_dir/fakeregfile_128x64.lib
read_verilog $out_dir/netlist.v
link_design $top

# Library time unit is 1 ps. Every port gets a fifth of the period outside
# the unit. Reset is not timed, because it is buffered only in layout.
set period 2500
set io_delay 500
create_clock -name clk -period $period [get_ports clk_i]
set data_inputs [lsearch -all -inline -not [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The worst paths in full, then the worst path to every failing or near
# endpoint in one line each, which syn/summary.py sorts by unit
report_checks -path_delay max -format full -digits 1 -group_path_count 100 -endpoint_path_count 1
puts "endpoints"
report_checks -path_delay max -format summary -digits 1 -group_path_count 50000 \
  -endpoint_path_count 1 -slack_max 1000
puts "summary"
report_worst_slack -max -digits 1
report_tns -digits 1
