HBD_HIER_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(HBD_HIER_DIR)../config.mk

export DESIGN_NAME = hbd_features
export DESIGN_NICKNAME = features_hier
export VERILOG_TOP_PARAMS = PIXEL_W 12 TILE_MAX 64 LANES 4 TREES 64 DEPTH 4

# BLOCKS
# Every folder here with a config.mk is a block, named after the master that
# the parent instantiates.
export BLOCKS := $(patsubst $(HBD_HIER_DIR)%/config.mk,%,$(wildcard $(HBD_HIER_DIR)*/config.mk))
export SYNTH_CANONICALIZE_TCL = $(HBD_HIER_DIR)masters.tcl

# BLOCK LIBERTY FILES
# The abstract step writes <block>_WC.lib and <block>_BC.lib, one for each of
# CORNERS, while the flow adds a <block>_typ.lib to ADDITIONAL_LIBS and names
# it as a target of the block rule. The _typ.lib is a link to the WC model,
# made before the block is built, so the rule's targets exist once the
# abstract is written and a finished block is never rebuilt. Synthesis reads
# it through LIB_FILES, which is the WC set anyway, and each corner reads its
# own model instead.
HBD_BLOCK_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(or $(FLOW_VARIANT),base)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out %_typ.lib,$(ADDITIONAL_LIBS)) \
  $(foreach block,$(BLOCKS),$(call HBD_BLOCK_RESULTS,$(block))/$(block)_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out %_typ.lib,$(ADDITIONAL_LIBS)) \
  $(foreach block,$(BLOCKS),$(call HBD_BLOCK_RESULTS,$(block))/$(block)_BC.lib)

$(foreach block,$(BLOCKS),$(eval $(call HBD_BLOCK_RESULTS,$(block))/$(block).lef \
  $(call HBD_BLOCK_RESULTS,$(block))/$(block)_typ.lib: | hbd-typ-link-$(block)))

.PHONY: $(addprefix hbd-typ-link-,$(BLOCKS))
$(addprefix hbd-typ-link-,$(BLOCKS)): hbd-typ-link-%:
	mkdir -p $(call HBD_BLOCK_RESULTS,$*)
	ln -sfn $*_WC.lib $(call HBD_BLOCK_RESULTS,$*)/$*_typ.lib

# FLOORPLAN
# The utilization counts the block outlines, which already hold the blocks'
# own 40 %, so the shared figure would give a 289 um die with 5 % of its core
# in standard cells.
export CORE_UTILIZATION = 60

# The blocks bring their grid out on M5 and the fakeram macros of the history
# on M4, so the parent's grid connects each kind on its own layer pair.
export PDN_TCL = $(HBD_HIER_DIR)pdn.tcl
