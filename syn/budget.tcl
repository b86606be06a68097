# Port budgets of the laid-out units in a synthesized netlist, run like sta.tcl
set top $::env(SYN_TOP)
set out_dir $::env(SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set sdc_file syn/pnr/constraint.sdc
set unit_instances {u_seq u_sb u_cmt g_lane[0].u_lane g_lane[1].u_lane g_lane[2].u_lane
  g_lane[3].u_lane u_perm u_red u_lsu}
set untimed_ports {clk_i rst_ni}

proc fail {message} {
  puts "budget: FAIL, $message"
  exit 1
}

proc ps {seconds} {
  return [expr {round([sta::time_sta_ui $seconds] * 10) / 10.0}]
}

# Worst arrival and required time of a leaf pin or port in ps, empty where none
proc pin_times {pin} {
  set arrival {}
  set required {}
  foreach vertex [$pin vertices] {
    foreach rf {rise fall} {
      set paths [$vertex path_iterator $rf max]
      while {[$paths has_next]} {
        set path [$paths next]
        set time [ps [$path arrival]]
        if {$arrival eq "" || $time > $arrival} {
          set arrival $time
        }
        set time [ps [$path required]]
        if {abs($time) < 1e9 && ($required eq "" || $time < $required)} {
          set required $time
        }
      }
      $paths finish
    }
  }
  return [list $arrival $required]
}

# An unconnected input port has an arrival and a required time of 0, which
# is no figure at all
proc has_fanout {pin} {
  foreach vertex [$pin vertices] {
    set edges [$vertex out_edge_iterator]
    set any [$edges has_next]
    $edges finish
    if {$any} {
      return 1
    }
  }
  return 0
}

proc min_time {a b} {
  if {$a eq ""} { return $b }
  if {$b eq "" || $a < $b} { return $a }
  return $b
}

# Child of the top instance that holds a leaf pin
proc top_child {pin} {
  set instance [$pin instance]
  set parent [$instance parent]
  while {$parent ne $::top_instance} {
    set instance $parent
    set parent [$instance parent]
  }
  return $instance
}

# Earliest required time where a net leaves the top's own gates: at the pins
# of units and other blocks, at top-level flip-flops and at output ports. The
# loads inside the sending unit are left out.
proc end_required {net sender} {
  set required {}
  foreach load [sta::net_load_pins $net] {
    if {[$load is_top_level_port]} {
      set required [min_time $required [lindex [pin_times $load] 1]]
      continue
    }
    set child [top_child $load]
    if {$child eq $sender} {
      continue
    }
    set outputs {}
    if {[$child is_leaf]} {
      foreach vertex [$load vertices] {
        set edges [$vertex out_edge_iterator]
        while {[$edges has_next]} {
          set edge [$edges next]
          if {[$edge role] eq "combinational"} {
            lappend outputs [[$edge to] pin]
          }
        }
        $edges finish
      }
    }
    if {$outputs eq ""} {
      set required [min_time $required [lindex [pin_times $load] 1]]
    }
    foreach output $outputs {
      if {[$output net] eq "NULL"} {
        continue
      }
      if {![info exists ::gate_required($output)]} {
        set ::gate_required($output) {}
        set ::gate_required($output) [end_required [$output net] {}]
      }
      set required [min_time $required $::gate_required($output)]
    }
  }
  return $required
}

# Budget of a port bit: the input delay that the sender must meet, or the
# required time that the receiver must leave, from a pair or the defaults
proc port_limit {module direction port check} {
  set pair [port_pair $module $direction $port]
  if {$pair ne ""} {
    set ::pairs_used([list $pair $module $direction]) 1
  }
  if {$check eq "arrival"} {
    if {$pair eq ""} { return $::default(input) }
    return [lindex $pair 5]
  }
  if {$pair eq ""} { return [expr {$::default(period) - $::default(output)}] }
  return [expr {$::default(period) - [lindex $pair 2]}]
}

# One port bit into the table, keyed by instance, port name and direction
proc record {instance module port direction check time} {
  set name [regsub {\[[0-9]+\]$} $port {}]
  set key [list $instance $name $direction]
  set limit [port_limit $module $direction $port $check]
  if {![info exists ::ports($key)]} {
    set ::ports($key) [list $check $limit {} {} 0 0 0]
  }
  lassign $::ports($key) check limit worst worst_bit bits failing untimed
  incr bits
  if {$time eq ""} {
    incr untimed
  } else {
    if {$check eq "arrival"} {
      set slack [expr {$limit - $time}]
    } else {
      set slack [expr {$time - $limit}]
    }
    if {$slack < 0} {
      incr failing
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set worst_bit $port
    }
  }
  set ::ports($key) [list $check $limit $worst $worst_bit $bits $failing $untimed]
}

proc check_design {} {
  global top out_dir lib_dir sdc_file default

  # Period and default delays of the block constraints
  set sdc [read [open $sdc_file]]
  foreach {name pattern} {period {set clk_period ([0-9.]+)} input {set_input_delay -max ([0-9.]+)}
    output {set_output_delay -max ([0-9.]+)}} {
    if {![regexp $pattern $sdc -> default($name)]} {
      fail "no $name in $sdc_file"
    }
  }

  # The platform's libraries time some output pins against themselves, which
  # OpenSTA warns about and ignores
  suppress_msg 1212
  foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
    read_liberty $out_dir/$group.lib
  }
  read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  read_liberty $lib_dir/fakeregfile_128x64.lib
  read_verilog $out_dir/netlist.v
  if {![link_design $top]} {
    fail "$top does not link"
  }
  set ::top_instance [sta::top_instance]

  # Delay pairs, whole and within the period
  foreach row $::port_pairs {
    if {[llength $row] != 8 || ![string is double -strict [lindex $row 2]]
        || ![string is double -strict [lindex $row 5]] || ![string is double -strict [lindex $row 6]]
        || [string trim [lindex $row 7]] eq ""} {
      fail "malformed delay pair: $row"
    }
    lassign $row out_module out_ports out_delay in_module in_ports in_delay wire
    if {$out_delay + $in_delay + $wire > $default(period)} {
      fail "delay pair $out_module $out_ports to $in_module $in_ports exceeds the period"
    }
  }

  set units {}
  if {$top eq "ev_top" || [info exists ::env(BUDGET_INSTANCES)]} {
    set names $::unit_instances
    if {[info exists ::env(BUDGET_INSTANCES)]} {
      set names $::env(BUDGET_INSTANCES)
    }
    set units [find_units $names]
  }

  # The block constraints on the netlist's own ports, with its delay pairs.
  # Reset is not timed, because it is buffered only in layout.
  set module $top
  if {[info exists ::env(BUDGET_MODULE)]} {
    set module $::env(BUDGET_MODULE)
  }
  set ::env(PORT_BUDGET_MODULE) $module
  read_sdc $sdc_file
  if {[llength [get_ports -quiet rst_ni]] > 0} {
    set_false_path -from [get_ports rst_ni]
  }
  set start [clock milliseconds]
  sta::find_requireds
  set ::search_time [expr {([clock milliseconds] - $start) / 1000.0}]
  set start [clock milliseconds]
  if {$units ne ""} {
    puts "budget: units of $top at $default(period) ps, default input delay $default(input) ps,\
      output delay $default(output) ps"
    check_units $units
  } else {
    puts "budget: $top alone as $module at $default(period) ps, default input delay\
      $default(input) ps, output delay $default(output) ps"
    check_unit $module
  }
  set ::query_time [expr {([clock milliseconds] - $start) / 1000.0}]
}

# Whole design: the boundary pins of each unit instance
proc find_units {names} {
  set found {}
  set children [$::top_instance child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    dict set found [get_name $child] $child
  }
  $children finish
  set units {}
  foreach name $names {
    if {![dict exists $found $name]} {
      fail "no instance $name in $::top"
    }
    dict set units $name [dict get $found $name]
  }
  return $units
}

proc check_units {units} {
  set modules {}
  dict for {name instance} $units {
    set module [lindex [split [get_name [$instance cell]] "\$"] 0]
    lappend modules $module
    set count 0
    set pins [$instance pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      set port [$pin port_name]
      if {[$pin is_pwr_gnd] || [regsub {\[[0-9]+\]$} $port {}] in $::untimed_ports} {
        continue
      }
      incr count
      set direction [sta::pin_direction $pin]
      if {[$pin net] eq "NULL"} {
        record $name $module $port $direction [expr {$direction eq "input" ? "arrival" : "required"}] {}
      } elseif {$direction eq "input"} {
        set arrival {}
        foreach driver [sta::net_driver_pins [$pin net]] {
          set time [lindex [pin_times $driver] 0]
          if {$time ne "" && ($arrival eq "" || $time > $arrival)} {
            set arrival $time
          }
        }
        record $name $module $port input arrival $arrival
      } elseif {$direction eq "output"} {
        record $name $module $port output required [end_required [$pin net] $instance]
      } else {
        fail "$name/$port is $direction"
      }
    }
    $pins finish
    if {$count == 0} {
      fail "no pins on $name"
    }
  }

  # A pair must name a checked unit and match its ports
  foreach row $::port_pairs {
    lassign $row out_module out_ports out_delay in_module in_ports
    foreach {module ports direction} [list $out_module $out_ports output $in_module $in_ports input] {
      if {$module ni $modules} {
        fail "delay pair names $module, which is not a checked unit"
      }
      if {![info exists ::pairs_used([list $row $module $direction])]} {
        fail "delay pair ports $module $ports match no $direction"
      }
    }
  }
}

# Unit alone: its own ports, outputs against the receiver's input delay and
# inputs against the sender's output delay
proc check_unit {module} {
  foreach port [get_ports *] {
    set pin [sta::get_port_pin $port]
    set name [get_name $port]
    if {[regsub {\[[0-9]+\]$} $name {}] in $::untimed_ports} {
      continue
    }
    lassign [pin_times $pin] arrival required
    set direction [sta::pin_direction $pin]
    if {$direction eq "output"} {
      record $module $module $name output arrival $arrival
    } elseif {$direction eq "input"} {
      if {![has_fanout $pin]} {
        set required {}
      }
      record $module $module $name input required $required
    } else {
      fail "port $name is $direction"
    }
  }
  if {[array size ::ports] == 0} {
    fail "no ports on $module"
  }
  foreach row $::port_pairs {
    lassign $row out_module out_ports out_delay in_module in_ports
    foreach {pair_module ports direction} [list $out_module $out_ports output $in_module $in_ports input] {
      if {$pair_module eq $module && ![info exists ::pairs_used([list $row $module $direction])]} {
        puts "budget: delay pair ports $module $ports match no $direction here"
      }
    }
  }
}

if {![info exists ::env(PORT_BUDGET_FILE)]} {
  set ::env(PORT_BUDGET_FILE) syn/pnr/port_budget.tcl
}
if {[catch {source $::env(PORT_BUDGET_FILE); check_design} message]} {
  fail $message
}

# Table by unit and port: the worst bit's arrival or required time, the limit
# it is held to and the slack, in ps
set format "%-18s %-36s %-6s %5s %10s %10s %10s %7s %7s"
puts [format $format instance port dir bits worst limit slack failing untimed]
set violations {}
foreach key [lsort [array names ports]] {
  lassign $key instance name direction
  lassign $ports($key) check limit slack worst_bit bits failing untimed
  if {$slack eq ""} {
    set worst -
    set slack_text -
  } else {
    if {$check eq "arrival"} {
      set worst [format %.1f [expr {$limit - $slack}]]
    } else {
      set worst [format %.1f [expr {$limit + $slack}]]
    }
    set slack_text [format %.1f $slack]
  }
  set kind [expr {$check eq "arrival" ? "arr" : "req"}]
  puts [format $format $instance $name [string range $direction 0 2] $bits "$kind $worst" \
    [format %.1f $limit] $slack_text $failing $untimed]
  if {$failing > 0} {
    lappend violations "$instance $name: $check $worst ps at $worst_bit against [format %.1f $limit]\
      ps, slack $slack_text ps, $failing of $bits bits"
  }
}

set total 0
foreach key [array names ports] {
  incr total [lindex $ports($key) 4]
}
puts "$total port bits, timing update $search_time s, port queries $query_time s"
puts "delay pairs"
foreach row $port_pairs {
  lassign $row out_module out_ports out_delay in_module in_ports in_delay wire reason
  puts "$out_module $out_ports $out_delay ps to $in_module $in_ports $in_delay ps, wire $wire ps: $reason"
}
puts "violations"
foreach line $violations {
  puts $line
}
if {[llength $violations] > 0} {
  puts "budget: FAIL, [llength $violations] ports"
  exit 1
}
puts "budget: PASS"
