# Elaboration check of ev_top across its units. syn/elab.tcl checks every unit
# on its own and writes its port arcs, so this pass reads ev_top over the stubs
# of syn/elab_stubs.py, checks the nets of ev_top itself and then looks for
# loops that pass through more than one unit.
yosys -import
source syn/elab_undriven.tcl
source syn/elab_arcs.tcl

set dir $::env(ELAB_DIR)
set top ev_top
if {[info exists ::env(ELAB_TOP)] && $::env(ELAB_TOP) ne ""} { set top $::env(ELAB_TOP) }
set nets_only [expr {[info exists ::env(ELAB_NETS_ONLY)] && $::env(ELAB_NETS_ONLY) eq "1"}]
set part [expr {$nets_only ? "top_nets" : "top"}]

yosys read_slang --top $top --keep-hierarchy --allow-toplevel-iface-ports -f $dir/stubs/stubs.f
hierarchy -check -top $top
yosys proc

# Every instance in the top is one of the units that make elab checks
set others "$top/c:* $top/t:\$* %d"
foreach unit [split [string trim $::env(ELAB_UNITS)]] {
  append others " $top/t:$unit %d $top/t:$unit\$* %d"
}
yosys select -assert-none {*}$others

# latches, undriven and multiply driven nets between the units
undriven_check $top $dir/${part}_undriven.txt
select -assert-none $top/t:\$dlatch $top/t:\$adlatch $top/t:\$dlatchsr
check -assert $top

# The nets alone when the unit parts have not all passed
if {$nets_only} { return }

# Each stub gives way to the port arcs of the part that elaborated its unit with
# the same parameter values. A stub that no part covers, or whose ports differ
# from those of the part, stops the check.
set params [stub_params $dir/top_params.txt]
yosys tee -q -o $dir/top_ports.txt dump -m x:*
set handle [open $dir/top_ports.txt]
set stub_ports [port_lists [read $handle]]
close $handle
set arcs ""
dict for {module values} $params {
  set file $dir/arcs/[param_key [lindex [split $module \$] 0] $values].il
  if {![file exists $file]} {
    error "no elaboration part covers $module ($values)"
  }
  set handle [open $file]
  set text [read $handle]
  close $handle
  set ports [port_lists $text]
  if {[llength [dict keys $ports]] != 1} {
    error "$file holds [llength [dict keys $ports]] modules"
  }
  if {[lindex [dict values $ports] 0] ne [dict get $stub_ports $module]} {
    error "ports of $module differ from those in $file"
  }
  foreach line [split $text \n] {
    if {[string match "module *" $line]} {
      append arcs "module \\$module\n"
    } elseif {$line ne "attribute \\top 1"} {
      append arcs $line\n
    }
  }
}
set handle [open $dir/top_arcs.il w]
puts $handle $arcs
close $handle
yosys read_rtlil -overwrite $dir/top_arcs.il
file delete $dir/top_arcs.il
hierarchy -check -top $top

# Loops across units. Flip-flops, clocked memory reads and memory writes end
# every path, so they are removed. Check works bit by bit, where scc would report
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
