# Herberton-BDT build, lint and test entry points.

BUILDS    ?= default small large
BUILD_DIR ?= build
NPROC     := $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Unit and top-level tests, each a script that ends with "N passed, M failed"
UNIT_TESTS := wrappers mul_wide div log2 moments features lane ensemble trigger trigger_env model_store regs recorder
TOP_TESTS  := model stimulus top_small top_default
TESTS      := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: ci lint elab test formal coverage mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix test-,$(TESTS))

ci: lint elab test formal

# LINT
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) --lint-only -Wall --top-module hbd_top -f rtl/build_$*.f
	$(SLANG) --quiet --top hbd_top -f rtl/build_$*.f

# ELABORATION (latches, loops, undriven and multiply driven nets)
elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/yosys.log -p "read_slang --top hbd_top -f rtl/build_default.f; \
	  hierarchy -check -top hbd_top; proc; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"

# TESTS
test: $(addprefix test-,$(TESTS))
	@bash dv/summary.sh $(BUILD_DIR)/logs $(TESTS)

$(addprefix test-,$(TESTS)): test-%:
	@mkdir -p $(BUILD_DIR)/logs
	@bash dv/run_test.sh $* $(BUILD_DIR)/logs/$*.log

# FORMAL (SymbiYosys proofs, each also an SVA checker in simulation)
formal:
	@mkdir -p $(BUILD_DIR)/logs
	@bash dv/run_test.sh formal $(BUILD_DIR)/logs/formal.log
	@bash dv/summary.sh $(BUILD_DIR)/logs formal

# COVERAGE (outside CI)
coverage:
	bash dv/coverage/run.sh

# MUTANTS (deliberate test bugs on copies, outside CI)
mutants:
	bash dv/mutants/run.sh

# SYNTHESIS AND TIMING (ASAP7, outside CI): make synth, make synth-units
include syn/synth.mk

# PLACE AND ROUTE (ASAP7, outside CI): make pnr, make pnr PNR_UNIT=ingress
include syn/pnr.mk

# GATE LEVEL (small-build netlist, outside CI): make gates
include dv/gate/gate.mk

clean:
	rm -rf $(BUILD_DIR)
