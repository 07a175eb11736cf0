SYN_WORK  ?= $(abspath $(BUILD_DIR)/syn)
SYN_BUILD := PIXEL_W 16 TILE_MAX 512 LANES 16 TREES 256 DEPTH 6
SYN_RTL   := $(abspath $(wildcard rtl/hbd_*.v))
SYN_ENV   := HBD_SYN_WORK=$(SYN_WORK)

# UNITS
# Name, top module and parameters of every unit that is timed on its own.
SYN_UNITS := mul_34x52 mul_43x43 div log2 crc32 moments ingress features \
             tree_lane scorer ensemble model_store recorder regs

syn_top_mul_34x52 := hbd_mul_wide
syn_par_mul_34x52 := A_W 34 B_W 52
syn_top_mul_43x43 := hbd_mul_wide
syn_par_mul_43x43 := A_W 43 B_W 43
syn_top_div       := hbd_div
syn_par_div       := NUM_W 88 DEN_W 87
syn_top_log2      := hbd_log2
syn_par_log2      := IN_W 34 INT_W 6 FRAC_W 34
syn_top_crc32     := hbd_crc32
syn_par_crc32     :=
$(foreach unit,moments ingress features tree_lane scorer ensemble model_store recorder regs,\
  $(eval syn_top_$(unit) := hbd_$(unit))$(eval syn_par_$(unit) := $(SYN_BUILD)))

.PHONY: synth synth-units synth-top $(addprefix synth-,$(SYN_UNITS))

# FULL DESIGN
synth: synth-top
	python3 syn/summary.py $(SYN_WORK)/top.timing

# UNITS ONE BY ONE
synth-units: $(addprefix synth-,$(SYN_UNITS))
	python3 syn/summary.py $(foreach unit,$(SYN_UNITS),$(SYN_WORK)/$(unit).timing)

syn_top_top := hbd_top
syn_par_top := $(SYN_BUILD)

# A unit that fails to synthesize leaves no timing line, and the summary
# reports it as failed.
synth-top: SYN_FILES :=
$(addprefix synth-,$(SYN_UNITS)): SYN_FILES = VERILOG_FILES="$(SYN_RTL)"

synth-top $(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/$*.timing
	@echo "synth $* ($(syn_top_$*) $(syn_par_$*))"
	@$(SYN_ENV) syn/synth.sh $(syn_top_$*) DESIGN_NICKNAME=$* $(SYN_FILES) \
	  VERILOG_TOP_PARAMS="$(syn_par_$*)" > $(SYN_WORK)/$*.synth.log 2>&1 \
	  && $(SYN_ENV) syn/sta.sh $(syn_top_$*) DESIGN_NICKNAME=$* $(SYN_FILES) \
	  VERILOG_TOP_PARAMS="$(syn_par_$*)" > $(SYN_WORK)/$*.timing 2>&1 \
	  || echo "synth $* failed, see $(SYN_WORK)/$*.synth.log"
