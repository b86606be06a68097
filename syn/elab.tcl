# Elaboration check of one unit, flattened: it reads, and has no latch, loop,
# undriven or multiply driven net. ELAB_TOP names the unit, ELAB_PARAMS its
# parameters (NAME=VALUE, space separated) and ELAB_DIR the folder for reports.
yosys -import
source syn/elab_undriven.tcl

set top $::env(ELAB_TOP)
set dir $::env(ELAB_DIR)
set params {}
foreach param [split [string trim $::env(ELAB_PARAMS)]] {
  if {$param ne ""} { lappend params -G $param }
}

# The unit's interfaces become plain ports of its own top
yosys read_slang --top $top --allow-toplevel-iface-ports {*}$params -f rtl/ev_top.f
hierarchy -check -top $top
undriven_check $top $dir/$top[join [split $::env(ELAB_PARAMS) " ="] ""]_buf.txt
yosys proc
opt_clean

# latches
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}

# loops, undriven and multiply driven nets
check -assert
