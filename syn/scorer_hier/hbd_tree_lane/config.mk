include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk

# DESIGN
export DESIGN_NAME = hbd_tree_lane
export DESIGN_NICKNAME = scorer_hier_hbd_tree_lane
export VERILOG_FILES = $(sort $(wildcard $(HBD_ROOT)/rtl/hbd_*.v))
export VERILOG_TOP_PARAMS = PIXEL_W 12 TILE_MAX 64 LANES 4 TREES 64 DEPTH 4

# FLOORPLAN
# The scorer's power stripes on M6 must reach the lane's own grid, so the
# lane routes on M2 to M5 only and its grid ends in M5 pins.
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(HBD_ROOT)/syn/pdn_block.tcl

# Every macro pin is on M4 at the left edge, so the macros are placed by hand
# with a row channel in front of each pin edge, as in the default lane.
export MACRO_PLACEMENT_TCL = $(HBD_ROOT)/syn/scorer_hier/hbd_tree_lane/macros.tcl

# The lane's 3,387 ports sit on three edges, and the left edge faces the die
# edge of the scorer, where no pin could be reached. A first run on a 117 um
# die stopped in global routing with 222 overflowed edges on M2 and M4,
# where nets crossed the macro columns close to the bottom edge, so the die
# is larger and the macros keep clear of the pin edges.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 138.24 138.24
export CORE_AREA = 1.08 1.08 137.16 137.16
export PLACE_PINS_ARGS = -exclude left:*

# The clock pin is fixed at the middle of the right edge, which faces the
# scorer's middle rows in both the R0 and the MY lanes. Placed freely, it
# went near a corner, and the scorer's clock reached it over one wire of
# 315 ps. The pin placer places the other ports around it.
export IO_CONSTRAINTS = $(HBD_ROOT)/syn/scorer_hier/hbd_tree_lane/pins.tcl

# GLOBAL ROUTE
export PRE_GLOBAL_ROUTE_TCL = $(HBD_ROOT)/syn/scorer_hier/hbd_tree_lane/grt.tcl

# ABSTRACT
# The flow's BLOCKS rule names <block>_typ.lib among the targets of the
# abstract step, and a missing target would rebuild the lane on every run of
# the scorer. The abstract step therefore also writes a typical-corner model
# under that name. The scorer reads only the WC and BC models.
do-generate_abstract: export CORNERS = WC BC typ
export TYP_LIB_FILES = $(TC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
