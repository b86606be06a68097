# Port arcs of a unit: what is left of it once every flip-flop, clocked memory
# read and memory write is removed and only the cells on a path from an input
# to an output are kept. syn/elab_top.tcl puts them in place of the units to
# look for loops across units.

# Key of one set of parameter values, as the stubs of syn/elab_stubs.py print it
proc param_key {unit values} {
  return ${unit}_[regsub -all {[^A-Za-z0-9]+} $values _]
}

# Parameter values of every stub in the design, as a dict from module name
proc stub_params {report} {
  yosys tee -q -o $report dump -m a:elab_param
  set params [dict create]
  set module ""
  set handle [open $report]
  while {[gets $handle line] >= 0} {
    if {[regexp {^module \\(\S+)$} $line -> name]} {
      set module $name
    } elseif {[regexp {^\s*attribute \\elab_param "(.*)"$} $line -> values]} {
      dict set params $module $values
    }
  }
  close $handle
  return $params
}

# Port declarations of every module in an RTLIL text, without their positions
proc port_lists {text} {
  set ports [dict create]
  set module ""
  foreach line [split $text \n] {
    if {[regexp {^module \\(\S+)$} $line -> name]} {
      set module $name
      dict set ports $module {}
    } elseif {[regexp {^\s*wire (.*)(input|output|inout) [0-9]+ (\S+)$} $line -> type dir port]} {
      dict lappend ports $module "$type$dir $port"
    }
  }
  dict map {module list} $ports { lsort $list }
}

proc write_arcs {file} {
  yosys delete t:\$*dff* t:\$memwr_v2 t:\$memrd_v2 r:CLK_ENABLE=1 %i t:\$scopeinfo
  yosys opt_clean
  yosys select -set paths i:* %co* o:* %ci* %i
  yosys delete c:* @paths %d
  yosys opt_clean

  # Nets that flip-flops drove end every path, so they become constants
  yosys setundef -undriven -zero
  yosys opt_clean -purge
  yosys setattr -unset src -unset hdlname
  yosys write_rtlil $file
}
