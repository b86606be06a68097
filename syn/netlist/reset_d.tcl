# Proofs under reset on a unit netlist for netlist-reset-d and netlist-reset-out; run with
# yosys -c from the repository root
yosys -import

set syn_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set value 0
if {[info exists ::env(VALUE)]} { set value $::env(VALUE) }
set timeout 1800

set libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  lappend libs $syn_dir/$group.lib
}
lappend libs $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# The cells stay black boxes until the cone is cut, because their functions
# flattened over a whole lane took 6 GB before the proof began
foreach lib $libs { read_liberty -lib $lib }
read_liberty -lib $lib_dir/fakeregfile_128x64.lib
read_verilog $syn_dir/netlist.v
hierarchy -top $::env(SYN_TOP)
flatten
opt_clean

# Cone traversal stops at the D pin of the rising-edge flip-flops. Any other
# sequential cell is traversed like a gate, so its whole cone stays in the
# proof.
set flops {}
set stop {}
set through {}
foreach flop {DFFHQNx1 DFFHQNx2 DFFHQNx3 DFFHQx4} {
  lappend flops t:${flop}_ASAP7_75t_R
  append stop ":-${flop}_ASAP7_75t_R\[D\]"
  append through ":+${flop}_ASAP7_75t_R\[D\]"
}
select -set flops {*}$flops

if {[info exists ::env(D_NET)]} {
  # Only the gates between the flip-flops and D_NET, which has no port to keep it
  select -set cone w:$::env(D_NET) %ci*$stop
  setattr -set keep 1 w:$::env(D_NET)
} elseif {[info exists ::env(HOLD)]} {
  # One cycle from the held nets: the gates to them and to the port, and the
  # D logic of the flip-flops those gates read
  set hold {}
  set roots {}
  foreach item $::env(HOLD) {
    lassign [split $item =] net held_value
    lappend hold $net $held_value
    regexp {^[^\[]+} $net wire
    lappend roots w:$wire
  }
  regexp {^[^\[]+} $::env(OUT_BIT) port
  set union w:$port
  foreach root $roots { lappend union $root %u }
  select -set cone {*}$union %ci*$stop
  select -set front @cone @flops %i
  select -set cone @cone @front %ci1$through %ci*$stop %u
  foreach root $roots { setattr -set keep 1 $root }
} else {
  # A flip-flop n flip-flops back from the port (n = 1 when only gates lie
  # between) reaches the bit in cycle CYCLE through its value at the first
  # step at the earliest, and only when n is CYCLE + 2. We keep the logic of
  # the D inputs up to n = CYCLE + 1 and delete the rest, which leaves the D
  # inputs beyond undriven and so free in every step. Freeing a D input can
  # only add behaviours, so a proof still holds, and the bit's function in
  # that cycle does not change.
  regexp {^[^\[]+} $::env(OUT_BIT) port
  select -set cone w:$port %ci*$stop
  setattr -set keep 1 w:$port
  select -set expanded w:$port
  for {set level 1} {$level <= $::env(CYCLE) + 1} {incr level} {
    select -set front @cone @flops %i @expanded %d
    if {[lindex [tee -q -s result.string select -count @front] 0] == 0} break
    select -set expanded @expanded @front %u
    select -set cone @cone @front %ci1$through %ci*$stop %u
  }
}
delete {*}{t:* @cone %d}
opt_clean
set kept [lindex [tee -q -s result.string select -count @flops] 0]
log "Cone kept: [lindex [tee -q -s result.string select -count t:*] 0] cells, $kept flip-flops"
if {![info exists ::env(D_NET)] && ![info exists ::env(HOLD)]} {
  log "Flip-flops with their D logic: [lindex [tee -q -s result.string select -count @expanded @flops %i] 0]"
}

# The cells of the cone get their Liberty functions
foreach lib $libs { read_liberty -overwrite -ignore_miss_func $lib }
hierarchy -top $::env(SYN_TOP)
flatten
opt_clean
dffunmap

# D_NET holds VALUE whenever rst_ni is low, with every input and cut-open flip-flop free
if {[info exists ::env(D_NET)]} {
  expose -evert-dff
  opt_clean
  sat -ignore-unknown-cells -timeout $timeout -set rst_ni 0 -prove $::env(D_NET) $value -verify
} elseif {[info exists ::env(HOLD)]} {
  # Induction step after release. If the held nets have their values in a cycle
  # with rst_ni high and the inputs at 0, they have them in the next cycle and
  # OUT_BIT is VALUE there, from any state of the other flip-flops.
  set held {}
  foreach port [split [string trim [tee -q -s result.string select -list i:*]] "\n"] {
    set name [string range $port [expr {[string first / $port] + 1}] end]
    if {$name ni {clk_i rst_ni}} { lappend held -set $name 0 }
  }
  set assumed {}
  set proved {}
  foreach {net held_value} $hold {
    lappend assumed -set-at 1 $net $held_value
    lappend proved -prove $net $held_value
  }
  sat -ignore-unknown-cells -timeout $timeout -seq 2 -prove-skip 1 -set rst_ni 1 {*}$held {*}$assumed \
    {*}$proved -prove $::env(OUT_BIT) $value -verify
} else {
  # OUT_BIT holds VALUE in cycle CYCLE of netlist-xreset (0 is the reset cycle after the
  # edge), from any flip-flop state, with the inputs held at 0. Cells without a function
  # (the register file macro) leave their outputs free, which can only make a proof fail.

  # Yosys steps every flip-flop once per time step, which is the netlist's behaviour only
  # if each is a rising-edge flip-flop on clk_i
  select -assert-none {*}{t:$_*DFF* t:$_DLATCH* %u t:$_SR_* %u t:$_*FF* %u t:$*ff* %u
    t:$*latch* %u w:clk_i %co1:+[C] t:$_DFF_P_ %i %d}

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
