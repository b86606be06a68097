# Elaboration check of one unit, flattened: it reads, and has no latch, loop,
# undriven or multiply driven net. ELAB_TOP names the unit, ELAB_PARAMS its
# parameters (NAME=VALUE, space separated) and ELAB_DIR the folder for reports.
# The port arcs of the unit go to ELAB_DIR/arcs for syn/elab_top.tcl.
yosys -import
source syn/elab_undriven.tcl
source syn/elab_arcs.tcl

set top $::env(ELAB_TOP)
set dir $::env(ELAB_DIR)
set params {}
foreach param [split [string trim $::env(ELAB_PARAMS)]] {
  if {$param ne ""} { lappend params -G $param }
}
set name $top[join [split $::env(ELAB_PARAMS) " =:"] ""]

# Parameter values as the top part sees them, read from the stub of the unit
yosys read_slang --top $top --allow-toplevel-iface-ports {*}$params -f $dir/stubs/stubs.f
set key [param_key $top [dict get [stub_params $dir/${name}_params.txt] $top]]
design -reset

# The unit's interfaces become plain ports of its own top
yosys read_slang --top $top --allow-toplevel-iface-ports {*}$params -f rtl/ev_top.f
hierarchy -check -top $top
undriven_check $top $dir/${name}_undriven.txt
yosys proc
opt_clean

# latches
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}

# loops, undriven and multiply driven nets
check -assert

write_arcs $dir/arcs/$key.il
