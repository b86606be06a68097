# read_slang drives a variable that nothing assigns with x through a $buf, which
# check takes for a driver. Such a buffer is an undriven net here.
proc undriven_check {selection report} {
  yosys tee -q -o $report dump $selection/t:\$buf
  set handle [open $report]
  set undriven {}
  set input ""
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {[string match "cell *" $line]} {
      set input ""
    } elseif {[string match "connect \\\\A *" $line]} {
      set input [string range $line 10 end]
    } elseif {[string match "connect \\\\Y *" $line] && [regexp {'[01]*x} $input]} {
      lappend undriven [string range $line 10 end]
    }
  }
  close $handle
  if {[llength $undriven]} {
    error "undriven nets: [join $undriven {, }]"
  }
}
