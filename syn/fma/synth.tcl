# Slow-corner synthesis of ev_fma for ASAP7; run with yosys -c from the repository root
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Outputs go to FMA_SYN_DIR, by default build/fma/syn
if {[info exists ::env(FMA_SYN_DIR)]} {
  set out_dir $::env(FMA_SYN_DIR)
} else {
  set out_dir build/fma/syn
}
file mkdir $out_dir
set libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  set plain $out_dir/$group.lib
  if {![file exists $plain]} {
    exec gzip -dc $lib_dir/asap7sc7p5t_$group.lib.gz > $plain
  }
  lappend libs $plain
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
lappend libs $seq_lib

set sources {rtl/ev_pkg.sv}
foreach line [split [read [open rtl/fma/ev_fma.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}

foreach lib $libs { read_liberty -lib $lib }
read_slang {*}$sources --top ev_fma
hierarchy -check -top ev_fma
synth -top ev_fma -flatten -noabc
dfflibmap -liberty $seq_lib

# Delay-driven mapping with the flow's buffering and sizing script
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_libs {}
foreach lib $libs { lappend abc_libs -liberty $lib }
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out_dir/abc.constr -D 2500 \
  {*}$abc_libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
setundef -zero
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
autoname
tee -o $out_dir/stat.txt stat -liberty [lindex $libs 0] -liberty [lindex $libs 1] -liberty [lindex $libs 2] -liberty [lindex $libs 3] -liberty $seq_lib
write_verilog -noattr $out_dir/ev_fma_netlist.v
