# Power grid of a block that is placed as a macro in its parent: the platform's
# block grid, and for RAM macros inside the block an element grid that ties
# their M4 rails to the block's M5 stripes. The platform's block grid leaves
# those rails unconnected.
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

set ram_masters {}
foreach macro [find_macros] {
  dict set ram_masters [[$macro getMaster] getName] 1
}

if {[dict size $ram_masters] > 0} {
  set halo_x $::env(MACRO_ROWS_HALO_X)
  set halo_y $::env(MACRO_ROWS_HALO_Y)
  define_pdn_grid -macro -cells [dict keys $ram_masters] \
    -halo "$halo_x $halo_y $halo_x $halo_y" -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
