PNR_WORK    ?= $(abspath $(BUILD_DIR)/pnr)
PNR_CORES   ?= 2
PNR_RTL     := $(abspath $(sort $(wildcard rtl/hbd_*.v)))
PNR_DEFAULT := PIXEL_W 16 TILE_MAX 512 LANES 16 TREES 256 DEPTH 6
PNR_SMALL   := PIXEL_W 12 TILE_MAX 64 LANES 4 TREES 64 DEPTH 4

# UNITS
# Every unit is laid out alone with syn/config.mk and syn/constraint.sdc. The
# widths below are those the default build passes down, taken from its
# elaborated hierarchy. A module instantiated at several widths is laid out
# at its widest. hbd_scorer is laid out with its lanes as blocks, below.
PNR_UNITS := crc32 ingress recorder rst_sync trigger axi_rd injector regs model_store \
             moments_beat moments_seg moments_acc moments_mul history \
             mul_34x52 mul_43x43 div log2 features_adder features_flux \
             tree_lane ensemble moments_small

pnr_top_crc32          := hbd_crc32
pnr_par_crc32          :=
pnr_top_rst_sync       := hbd_rst_sync
pnr_par_rst_sync       :=
# Two flops at the shared utilization give a 2 um2 core that cannot hold the
# flops and tap cells, so this unit alone gets a larger core.
pnr_opt_rst_sync       := CORE_UTILIZATION=5
pnr_top_axi_rd         := hbd_axi_rd
pnr_par_axi_rd         :=
pnr_top_moments_seg    := hbd_moments_seg
pnr_par_moments_seg    := W 43
pnr_top_moments_acc    := hbd_moments_acc
pnr_par_moments_acc    := W 52 IN_W 43
pnr_top_moments_mul    := hbd_moments_mul
pnr_par_moments_mul    := A_W 18 B_W 25
pnr_top_history        := hbd_history
pnr_par_history        := $(PNR_DEFAULT) PREV_AT 3 MIN_AT 10
pnr_top_mul_34x52      := hbd_mul_wide
pnr_par_mul_34x52      := A_W 34 B_W 52
pnr_top_mul_43x43      := hbd_mul_wide
pnr_par_mul_43x43      := A_W 43 B_W 43
pnr_top_div            := hbd_div
pnr_par_div            := NUM_W 88 DEN_W 87
pnr_top_log2           := hbd_log2
pnr_par_log2           := IN_W 34 INT_W 6 FRAC_W 34
pnr_top_features_adder := hbd_features_adder
pnr_par_features_adder := W 88 LAT 3
pnr_top_features_flux  := hbd_features_flux
pnr_par_features_flux  := $(PNR_DEFAULT) AGE_W 79 T_TOK 1 T_HIST 3 T_MIN 10 T_LOG 1 T_LADD 7 T_OUT 78 ADD_LAT 3
# The macro placer left the lane's left-edge M4 macro pins 4 um from the next
# macro with no rows between, and global routing never converged, so the
# macros are placed by hand with a row channel in front of every pin edge.
# The die lies between the 161 um of the earlier runs and the 250 um on which
# the detailed router ran out of memory. The core's right edge is the first
# site boundary past the leaf macro, so no strip of rows is left beside it.
# No port is placed on the right edge or under the leaf macro, because the
# macro blocks M1 to M4 there and the nets of right-edge ports overflowed M6
# above it.
pnr_opt_tree_lane      := CORE_UTILIZATION= DIE_AREA="0 0 190.026 203.04" CORE_AREA="1.08 1.08 188.946 201.96" \
                          PLACE_PINS_ARGS="-exclude right:* -exclude bottom:168-191" \
                          MACRO_PLACEMENT_TCL=$(abspath syn/tree_lane_macros.tcl)
# The moments unit is laid out whole at the small build, so that the paths
# between its sub-units are timed after routing.
pnr_top_moments_small  := hbd_moments
pnr_par_moments_small  := $(PNR_SMALL)
$(foreach unit,ingress recorder trigger injector regs model_store moments_beat tree_lane ensemble,\
  $(eval pnr_top_$(unit) := hbd_$(unit))$(eval pnr_par_$(unit) := $(PNR_DEFAULT)))

# SCORER WITH HARDENED LANES
# hbd_scorer at the small build, with its lane laid out first as a block
# (BLOCKS in the flow) and placed four times in the scorer as a macro. The
# scorer's config is syn/<unit>/config.mk and the block's is
# syn/<unit>/<block>/config.mk, the folder layout the flow expects. Every
# setting is in those configs, because the flow hands its own command line
# down to the block's build.
PNR_HIER_UNITS += scorer_hier
pnr_blocks_scorer_hier := hbd_tree_lane

# FEATURE ENGINE WITH HARDENED ARITHMETIC
# hbd_features at the small build, with the divider, both multipliers and the
# flux unit (log2 inside it) laid out first as blocks. Each block's master is
# named for its widths, because the two multipliers share one RTL module.
PNR_HIER_UNITS += features_hier
pnr_blocks_features_hier := hbd_div_62_61 hbd_features_flux_small hbd_mul_wide_24x36 hbd_mul_wide_30x30

PNR_UNIT ?= $(PNR_UNITS) $(PNR_HIER_UNITS)

PNR_FLOW = make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(pnr_top_$*) DESIGN_NICKNAME=$* WORK_HOME=$(PNR_WORK)/$* NUM_CORES=$(PNR_CORES) \
  VERILOG_FILES="$(PNR_RTL)" VERILOG_TOP_PARAMS="$(pnr_par_$*)" $(pnr_opt_$*)
PNR_LOG = $(PNR_WORK)/$*/logs/asap7/$*/base

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-sta-,$(PNR_UNITS))

# A hierarchical unit has one table row per block and one for the parent.
PNR_ROWS = $(foreach unit,$(PNR_UNIT),$(if $(filter $(unit),$(PNR_HIER_UNITS)),$(call pnr_hier_rows,$(unit)),$(unit)))

# LAYOUT AND SIGN-OFF TABLE
pnr: $(addprefix pnr-,$(PNR_UNIT))
	python3 syn/pnr_summary.py $(PNR_WORK) $(PNR_ROWS)

# Times and tabulates layouts that have already finished, without running the flow.
pnr-report: $(addprefix pnr-sta-,$(PNR_UNIT))
	python3 syn/pnr_summary.py $(PNR_WORK) $(PNR_ROWS)

# A unit whose flow fails leaves no timing log, and the table reports it.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_LOG)/pnr_sta.log
	@echo "pnr $* ($(pnr_top_$*) $(pnr_par_$*))"
	@( $(PNR_FLOW) > $(PNR_WORK)/$*/flow.log 2>&1; echo "exit $$?" >> $(PNR_WORK)/$*/flow.log )
	@grep -qx 'exit 0' $(PNR_WORK)/$*/flow.log && $(MAKE) --no-print-directory pnr-sta-$* \
	  || echo "pnr $* failed, see $(PNR_WORK)/$*/flow.log"

$(addprefix pnr-sta-,$(PNR_UNITS)): pnr-sta-%:
	@$(PNR_FLOW) RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta run > /dev/null 2>&1 \
	  || echo "pnr $* timing step failed, see $(PNR_LOG)/pnr_sta.log"

# HIERARCHICAL UNITS
# Each block is built to its abstract and timed alone, then the parent is
# built and timed. The parent's build finds the blocks' abstracts up to date.
# Flow logs are flow_<block>.log and flow.log in the unit's work area, each
# with start, end and exit lines.
PNR_HIER_FLOW = make -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_WORK)/$(1) NUM_CORES=$(PNR_CORES) \
  DESIGN_CONFIG=$(abspath syn/$(1)/$(if $(2),$(2)/)config.mk)
PNR_HIER_STA = $(PNR_HIER_FLOW) RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta run
pnr_hier_rows = $(addprefix $(1)/,$(pnr_blocks_$(1))) $(1)
pnr_hier_log = $(PNR_WORK)/$(1)/$(if $(2),flow_$(2).log,flow.log)
pnr_hier_base = $(PNR_WORK)/$(1)/logs/asap7/$(1)$(if $(2),_$(2))/base

# Runs one flow with its log and fails when the flow fails.
define pnr_hier_run
@mkdir -p $(PNR_WORK)/$(1)
@rm -f $(call pnr_hier_base,$(1),$(2))/pnr_sta.log
@echo "pnr $(1)$(if $(2),/$(2)) started $$(date '+%F %T')"
@( echo "start $$(date '+%F %T')"; $(call PNR_HIER_FLOW,$(1),$(2)) $(3); status=$$?; \
  echo "end $$(date '+%F %T')"; echo "exit $$status" ) > $(call pnr_hier_log,$(1),$(2)) 2>&1
@grep -qx 'exit 0' $(call pnr_hier_log,$(1),$(2)) \
  || { echo "pnr $(1)$(if $(2),/$(2)) failed, see $(call pnr_hier_log,$(1),$(2))"; exit 1; }
endef

define PNR_HIER_BLOCK_RULES
.PHONY: pnr-$(1)/$(2) pnr-sta-$(1)/$(2)
pnr-$(1)/$(2):
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
	$$(call pnr_hier_run,$(1),$(2),generate_abstract)
	@$(MAKE) --no-print-directory pnr-sta-$(1)/$(2)

pnr-sta-$(1)/$(2):
	@$(call PNR_HIER_STA,$(1),$(2)) > /dev/null 2>&1 || echo "pnr $(1)/$(2) timing step failed"
endef

# A failed block or parent leaves no timing log, and the table reports it. The
# parent is not started after a failed block.
define PNR_HIER_RULES
.PHONY: pnr-$(1) pnr-sta-$(1) pnr-parent-$(1) pnr-sta-parent-$(1)
pnr-$(1):
	@$(MAKE) --no-print-directory $(addprefix pnr-$(1)/,$(pnr_blocks_$(1))) \
	  && $(MAKE) --no-print-directory pnr-parent-$(1) || true

pnr-parent-$(1):
	$$(call pnr_hier_run,$(1),,)
	@$(MAKE) --no-print-directory pnr-sta-parent-$(1)

pnr-sta-$(1): $(addprefix pnr-sta-$(1)/,$(pnr_blocks_$(1))) pnr-sta-parent-$(1)

pnr-sta-parent-$(1):
	@$(call PNR_HIER_STA,$(1)) > /dev/null 2>&1 || echo "pnr $(1) timing step failed"
endef

$(foreach unit,$(PNR_HIER_UNITS),\
  $(foreach block,$(pnr_blocks_$(unit)),$(eval $(call PNR_HIER_BLOCK_RULES,$(unit),$(block))))\
  $(eval $(call PNR_HIER_RULES,$(unit))))
