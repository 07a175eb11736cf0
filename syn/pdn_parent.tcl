# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# MACRO GRIDS
# The platform's grid for a parent with blocks ties every macro on M5 to M6.
# That fits a block, whose own grid ends in M5 pins, but not a RAM or
# register-file macro, whose power pins are on M4, so the two kinds get
# separate grids.
set block_masters {}
set ram_masters {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if {[lsearch -exact $::env(BLOCKS) $master] >= 0} {
    lappend block_masters $master
  } else {
    lappend ram_masters $master
  }
}

# The grids keep the platform's 2 um halo. The parent's row halo is larger and
# would cut the straps that cross the channels between the blocks.
set halo {2.0 2.0 2.0 2.0}
if {[llength $block_masters] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $block_masters] -halo $halo \
    -voltage_domains {CORE} -name {blocks}
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}
if {[llength $ram_masters] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $ram_masters] -halo $halo \
    -voltage_domains {CORE} -name {rams}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
