# Slow-corner synthesis for ASAP7, hierarchical; run with yosys -c from the repository root
yosys -import

set top $::env(SYN_TOP)
set out_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

# Liberty files, unpacked once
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
set ram_lib $lib_dir/fakeregfile_128x64.lib

# Sources from the file lists, with the RAM wrapper taken from syn/ram
proc read_list {name} {
  set files {}
  foreach line [split [read [open $name]] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} continue
    if {[string match "-f *" $line]} {
      set files [concat $files [read_list [string trim [string range $line 2 end]]]]
    } elseif {$line eq "rtl/common/ev_ram_1r1w.sv"} {
      lappend files syn/ram/ev_ram_1r1w.sv
    } else {
      lappend files $line
    }
  }
  return $files
}
set sources [read_list $::env(SYN_F)]
set params {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) { lappend params -G $param }
}

foreach lib $libs { read_liberty -lib $lib }
read_liberty -lib $ram_lib
read_slang {*}$sources {*}$params --top $top --keep-hierarchy --allow-toplevel-iface-ports
hierarchy -check -top $top

# The front end gives every instance its own module. Lane units that do not
# depend on the lane number are folded onto lane 0's copy, so each is
# synthesized once and instantiated four times.
tee -q -o $out_dir/modules.txt ls
set modules [split [string trim [read [open $out_dir/modules.txt]]] "\n"]
foreach base {ev_fma ev_ialu ev_cvt ev_fdiv ev_vrf_bank} {
  set copies [lsort [lsearch -all -inline -glob $modules "*$base\$*"]]
  set first [string trim [lindex $copies 0]]
  foreach copy [lrange $copies 1 end] {
    chtype -map [string trim $copy] $first
  }
}
hierarchy -top $top

# Units and the LSU's blocks keep their own netlists, so cells are counted per unit
foreach unit {ev_seq ev_sb ev_cmt ev_perm ev_red ev_lane ev_vrf ev_vrf_bank ev_fma ev_ialu ev_cvt ev_fdiv
  ev_lsu ev_lsu_v0 ev_lsu_chk ev_lsu_ord ev_lsu_rd ev_lsu_wr ev_lsu_itab ev_lsu_ag ev_lsu_rot
  ev_lsu_ovl ev_utlb ev_lsu_chk_out ev_lsu_chk_buf ev_lsu_rd_req ev_lsu_rd_asm ev_lsu_rd_row
  ev_lsu_seg_pick} {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}

# FSM recoding is off, because its extraction of the permutation engine's
# state runs for many minutes over a 515-bit input cone and gains nothing here
synth -top $top -flatten -noabc -nofsm -run begin:fine

# Gate mapping runs one module at a time, because mapping the whole design at
# once holds every unit's fine-grained gates together and ran out of memory.
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_libs {}
foreach lib $libs { lappend abc_libs -liberty $lib }
tee -q -o $out_dir/kept.txt ls
foreach module [lrange [split [string trim [read [open $out_dir/kept.txt]]] "\n"] 1 end] {
  set pattern [string map {\[ ? \] ?} [string trim $module]]
  opt -fast -full $pattern
  memory_map $pattern
  opt -full $pattern
  techmap $pattern
  opt -fast $pattern
  dfflibmap -liberty $seq_lib $pattern
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out_dir/abc.constr -D 2500 \
    {*}$abc_libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG* $pattern
  opt_clean $pattern
}
setundef -zero
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
autoname

set stat_libs {}
foreach lib $libs { lappend stat_libs -liberty $lib }
tee -o $out_dir/stat.txt stat -top $top {*}$stat_libs -liberty $ram_lib
write_verilog -noattr $out_dir/netlist.v
