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
  {ev_seq chk.instr 1500 ev_lsu chk.instr 400 600
    "The page checker builds the first step's page range from the memory
    instruction in the cycle it takes it, about 1,240 ps from the port (make
    synth-lsu), because a register at the port would answer a unit-stride hit
    a cycle after the three cycles that the interface specification allows.
    ev_seq sends the instruction straight from its entry register (115 ps in
    make synth-seq). The receiver gets 1,500 ps, the sender 400 ps, and 600 ps
    cover the wire between the two blocks."}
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
