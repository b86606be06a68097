# Input cone of the shared port readies of one lane, stopped at flip-flops.
# Run with yosys -c from the repository root. Each ready may depend on flops
# and on its own port's row, and on no other input of the lane.
yosys read_slang -f syn/lane.f --top ev_lane --allow-toplevel-iface-ports
yosys hierarchy -check -top ev_lane
yosys proc
yosys flatten
yosys opt_clean

set failed 0
foreach {ready own} {
  lsu_wr.ready lsu_wr.row
  perm_wr.ready perm_wr.row
  red_wr.ready red_wr.row
  fdiv_wr_ready_o fdiv_wr_ready_o
  lsu_rd.req_ready lsu_rd.req_ready
  perm_rd.req_ready perm_rd.req_ready
  red_rd.req_ready red_rd.req_ready
} {
  yosys select -set cone "w:$ready" %cie*
  set inputs [yosys tee -q -s result.string select -list @cone i:* %i]
  set regs [llength [yosys tee -q -s result.string select -list @cone %ci1 t:*dff* %i]]
  set others {}
  foreach name $inputs {
    if {![string match "*$own*" $name]} { lappend others $name }
  }
  puts "cone of $ready: $regs flip-flops, inputs: [lsort $inputs]"
  if {[llength $others] != 0} {
    puts "FAIL: $ready depends on [lsort $others]"
    set failed 1
  }
}
if {$failed} { error "ready cone check failed" }
puts "ready cone check: PASS"
