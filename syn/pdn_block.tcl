# PLATFORM BLOCK GRID
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# MACRO GRID
# The platform's block grid has no grid for macros inside the block, so the
# register-file and RAM power pins on M4 are tied to the M5 stripes here, as
# the flat grid does.
define_pdn_grid -name {macros} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macros} -layers {M4 M5}
