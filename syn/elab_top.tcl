# Elaboration check of ev_top across its units. syn/elab.tcl checks every unit
# on its own, so this pass checks the nets of ev_top itself and then looks for
# loops that pass through more than one unit.
yosys -import
source syn/elab_undriven.tcl

set dir $::env(ELAB_DIR)
set top ev_top
if {[info exists ::env(ELAB_TOP)] && $::env(ELAB_TOP) ne ""} { set top $::env(ELAB_TOP) }

yosys read_slang --top $top --keep-hierarchy --allow-toplevel-iface-ports -f rtl/ev_top.f
hierarchy -check -top $top
yosys proc

# Every instance in the top is one of the units that make elab checks
set others "$top/c:* $top/t:\$* %d"
foreach unit [split [string trim $::env(ELAB_UNITS)]] {
  append others " $top/t:$unit %d $top/t:$unit\$* %d"
}
yosys select -assert-none {*}$others

# latches, undriven and multiply driven nets between the units
undriven_check $top $dir/top_buf.txt
select -assert-none $top/t:\$dlatch $top/t:\$adlatch $top/t:\$dlatchsr
check -assert $top

# Loops across units. Flip-flops, clocked memory reads and memory writes end
# every path, so they are removed, and what is left of each unit is the logic
# that reaches its outputs. Check works bit by bit, where scc would report
# loops through wide cells that no single bit closes.
delete t:\$*dff* t:\$memwr_v2 t:\$memrd_v2 r:CLK_ENABLE=1 %i
opt_clean
flatten
tee -q -o $dir/loops.log check
set handle [open $dir/loops.log]
set report [read $handle]
close $handle
if {[regexp -line {^.*logic loop.*$} $report line]} {
  puts $report
  error "combinational loop across units: $line"
}
if {![regexp {Found and reported [0-9]+ problems} $report]} {
  error "check printed no summary"
}
