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
  {ev_lsu vrf_wr.row 800 ev_lane lsu_wr.row 500 200
    "A lane's write ready is the owner flop of the bank that the row falls in, so
    the row passes the lane (259 ps at most in synth-lane) into its own ready, and
    the ready comes back through the AND of ev_top. A ready that ignored the row
    would have to mean both banks, and two ports stepping through rows in opposite
    banks, which now write a row each per cycle, would take turns."}
  {ev_lane lsu_wr.ready 500 ev_lsu vrf_wr.ready 900 200
    "Return of the row through the lane's owner select (see the row pair): the
    sender's 500 ps, the lane's 259 ps and ev_top's AND of four."}
  {ev_perm vrf_wr.row 800 ev_lane perm_wr.row 500 200
    "Same path as the LSU's row into the lane's write ready."}
  {ev_lane perm_wr.ready 500 ev_perm vrf_wr.ready 900 200
    "Same path as the LSU's write ready."}
  {ev_red vrf_wr.row 800 ev_lane red_wr.row 500 200
    "Same path as the LSU's row into the lane's write ready."}
  {ev_lane red_wr.ready 500 ev_red vrf_wr.ready 900 200
    "Same path as the LSU's write ready."}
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
