# Port delay pairs across unit boundaries, in ps
#
# A path that cannot be cut at a unit boundary without losing a specified rate
# gets a row here instead of the default delays of constraint.sdc. A row names
# the sending module and its output ports, their output delay, the receiving
# module and its input ports, their input delay, the allowance for the wire
# between the two blocks and the reason. Ports are matched by name without the
# bit index, as glob patterns. The sender's logic must fit in the input delay
# and the receiver's logic in the output delay, so the two delays and the wire
# allowance may add up to at most the period.
#
# Example row (not a real exception):
#   {ev_seq uop_valid_o 1100 ev_lane uop_valid_i 1200 200
#     "The micro-op valid feeds the lane's same-cycle pick, which the element
#     rate needs. 200 ps of wire cover the lane's distance from ev_seq."}
set ::port_pairs {
  {ev_lsu ans.* 1000 ev_cmt ans.* 250 250
    "The page check answer leaves ev_lsu from its answer register and passes
    through ev_cmt to the response port in the same cycle, because a unit-stride
    hit must be answered three cycles after acceptance. ev_cmt puts only the
    head record's field mux and the response valid behind the port."}
}

# Row of a module's port, or nothing where the defaults apply
proc port_pair {module direction port} {
  set name [regsub {\[[0-9]+\]$} $port {}]
  foreach row $::port_pairs {
    lassign $row out_module out_ports out_delay in_module in_ports in_delay
    if {$direction eq "output" && $module eq $out_module && [string match $out_ports $name]} {
      return $row
    }
    if {$direction eq "input" && $module eq $in_module && [string match $in_ports $name]} {
      return $row
    }
  }
  return {}
}
