# Proves that one flip-flop's D input of a unit netlist is 0 whenever rst_ni is low,
# whatever every other input and flip-flop holds. The flip-flops are cut open, so the
# proof covers the first reset edge from any state. Run with yosys -c from the repository
# root, with SYN_DIR, SYN_TOP and D_NET (the name of the D net in the netlist).
yosys -import

set syn_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty -ignore_miss_func $syn_dir/$group.lib
}
read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_verilog $syn_dir/netlist.v
hierarchy -top $::env(SYN_TOP)
flatten
opt_clean
dffunmap
expose -evert-dff
opt_clean
sat -set rst_ni 0 -prove $::env(D_NET) 0 -verify
