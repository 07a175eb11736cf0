source $::env(SCRIPTS_DIR)/util.tcl

# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
# The straps are those of the flat units, without a core ring.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# MACRO GRIDS
# Hardened blocks have their rails on M5 and are reached from the M6 straps.
# The fakeram macros have theirs on M4 and are reached from the M5 straps, as
# in the flat units.
set blocks {}
set rams {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[lsearch -exact $::env(BLOCKS) $master] >= 0} {
    dict set blocks $master 1
  } else {
    dict set rams $master 1
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
set halo [list $halo_x $halo_y $halo_x $halo_y]
if {[dict size $blocks] > 0} {
  define_pdn_grid -macro -cells [dict keys $blocks] -halo $halo \
    -voltage_domains {CORE} -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}
if {[dict size $rams] > 0} {
  define_pdn_grid -macro -cells [dict keys $rams] -halo $halo \
    -voltage_domains {CORE} -name {ram_grid}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
