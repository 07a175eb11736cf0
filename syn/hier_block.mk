include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# A block is placed as a macro in its parent, so its grid stops at M5 with a
# ring and pins there, and its routes stop at M5 too. The abstract blocks
# every layer the block uses, and the parent's M6 straps must cross the block
# to reach its rails.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5

# MASTER NAME
# A block's master is named apart from its RTL module (see the parent's
# masters.tcl), and the abstract files, the LEF macro and the Liberty cell all
# take DESIGN_NAME. The RTL top is read under its module name in the
# canonicalize step only and renamed there to the master name, which every
# later step uses. A variable built from DESIGN_NAME must be set with :=, or
# the canonicalize step sees the module name in it.
ifneq ($(HBD_RTL_TOP),)
do-yosys-canonicalize: export DESIGN_NAME = $(HBD_RTL_TOP)
export HBD_MASTER := $(DESIGN_NAME)
export SYNTH_CANONICALIZE_TCL = $(HBD_ROOT)/syn/hier_rename.tcl
endif
