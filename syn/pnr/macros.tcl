# Children that are laid out as blocks of their own become black boxes here,
# renamed to the top of their block, so the layout places their abstracts as
# macros. PNR_MACROS holds pairs of instance name and block top.
set top $::env(DESIGN_NAME)
set modules [split [string trim [tee -q -s result.string ls]] "\n"]
set done {}
foreach {instance block_top} [env_var_or_empty PNR_MACROS] {
  set suffix "\$$top.$instance"
  set matches {}
  foreach module $modules {
    set module [string trim $module]
    if { [string range $module end-[expr { [string length $suffix] - 1 }] end] eq $suffix } {
      lappend matches $module
    }
  }
  if { [llength $matches] != 1 } {
    error "no single module for instance $instance of $top: $matches"
  }
  set module [lindex $matches 0]

  # Yosys reads brackets in a name as a pattern, so they are matched by ?
  set pattern [string map {[ ? ] ?} $module]
  if { [lsearch -exact $done $block_top] < 0 } {
    yosys blackbox $pattern
    yosys rename $module $block_top
    lappend done $block_top
  }
  yosys chtype -map $module $block_top
}
yosys hierarchy -top $top
