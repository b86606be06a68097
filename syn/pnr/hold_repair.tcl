# Hold repair with a larger buffer cap, sourced before clock tree synthesis and
# global routing. The flow's repair stops with an error (RSZ-0060) once its new
# buffers reach a fifth of the instance count. A block whose flops nearly all
# take an input port through one gate, such as the v0 broadcast, needs more,
# so the repair in these steps may add up to one buffer per instance.
if { [info procs ::flow_repair_timing_helper] eq "" } {
  rename ::repair_timing_helper ::flow_repair_timing_helper
  proc ::repair_timing_helper { args } {
    ::flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
