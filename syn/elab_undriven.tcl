# read_slang drives a variable that nothing assigns with x through a $buf, which
# check takes for a driver. Such a buffer is an undriven net here. The x bits at
# the buffer inputs are given $anyseq drivers, so that the buffers behind them can
# be selected and only their nets written to the report.
proc undriven_check {module report} {
  yosys setundef -anyseq $module/t:\$buf
  yosys select -set undriven $module/t:\$anyseq %co:+\[Y\] %co:+\[A\] $module/t:\$buf %i
  yosys tee -q -o $report select -list @undriven %co:+\[Y\] @undriven %d
  set handle [open $report]
  set undriven [string trim [read $handle]]
  close $handle
  if {$undriven ne ""} {
    error "undriven nets: [join [split $undriven \n] {, }]"
  }
}
