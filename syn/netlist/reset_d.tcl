# Proofs under reset on a unit netlist for netlist-reset-d and netlist-reset-out; run with
# yosys -c from the repository root
yosys -import

set syn_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set value 0
if {[info exists ::env(VALUE)]} { set value $::env(VALUE) }
set timeout 1800

foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty -ignore_miss_func $syn_dir/$group.lib
}
read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty -lib $lib_dir/fakeregfile_128x64.lib
read_verilog $syn_dir/netlist.v
hierarchy -top $::env(SYN_TOP)
flatten
opt_clean
dffunmap

# D_NET holds VALUE whenever rst_ni is low, with every input and cut-open flip-flop free
if {[info exists ::env(D_NET)]} {
  expose -evert-dff
  opt_clean
  sat -ignore-unknown-cells -timeout $timeout -set rst_ni 0 -prove $::env(D_NET) $value -verify
} else {
  # OUT_BIT holds VALUE in cycle CYCLE of netlist-xreset (0 is the reset cycle after the
  # edge), from any flip-flop state, with the inputs held at 0. Cells without a function
  # (the register file macro) leave their outputs free, which can only make a proof fail.

  # Yosys steps every flip-flop once per time step, which is the netlist's behaviour only
  # if each is a rising-edge flip-flop on clk_i
  select -assert-none {*}{t:$_*DFF* t:$_DLATCH* %u t:$_SR_* %u t:$_*FF* %u t:$*ff* %u
    t:$*latch* %u w:clk_i %co1:+[C] t:$_DFF_P_ %i %d}

  # Only the cone of the output's port, to keep the unrolled problem small
  regexp {^[^\[]+} $::env(OUT_BIT) port
  delete -output {*}[list o:* w:$port %d]
  opt_clean

  set held {}
  foreach port [split [string trim [tee -q -s result.string select -list i:*]] "\n"] {
    set name [string range $port [expr {[string first / $port] + 1}] end]
    if {$name ni {clk_i rst_ni}} { lappend held -set $name 0 }
  }

  # Step 1 holds the state before the reset edge
  set steps [expr {$::env(CYCLE) + 2}]
  set reset {-set-at 1 rst_ni 0}
  for {set step 2} {$step <= $steps} {incr step} {
    lappend reset -set-at $step rst_ni [expr {$::env(CYCLE) == 0 ? 0 : 1}]
  }
  sat -ignore-unknown-cells -timeout $timeout -seq $steps -prove-skip [expr {$steps - 1}] {*}$reset {*}$held \
    -prove $::env(OUT_BIT) $value -verify
}
