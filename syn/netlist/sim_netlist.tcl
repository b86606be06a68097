# Turns the synthesized netlist into plain Verilog for Verilator: every ASAP7 cell is
# replaced by the function its Liberty file gives, and the register-file macros stay
# instances of our own model. Run with yosys -c from the repository root.
yosys -import

set syn_dir $::env(SYN_DIR)
set top $::env(SYN_TOP)
set out $::env(NETLIST_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty -ignore_miss_func $syn_dir/$group.lib
}
read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty -lib $lib_dir/fakeregfile_128x64.lib
read_verilog $syn_dir/netlist.v
hierarchy -check -top $top
flatten
opt_clean
if {[info exists ::env(NETLIST_NAME)]} {
  yosys rename $top $::env(NETLIST_NAME)
}
write_verilog -noattr $out
