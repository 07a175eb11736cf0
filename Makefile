# Herberton-BDT build, lint and test entry points.

BUILDS    ?= default small middle large
BUILD_DIR ?= build
SHELL     := /bin/bash
NPROC     := $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# COMPILER GATE AND CACHE
# Verilator's generated makefiles run every C++ compile through OBJCACHE.
# The gate holds a compile back while memory is short, runs it again when the
# kernel kills it, and calls ccache when it is installed. The cache is in
# build/ccache with the root as its base, so the mutant runner's copies
# under build/ hit the entries of the tree they were copied from.
export OBJCACHE := $(CURDIR)/dv/compile_gate.sh

# Unit and top-level tests, each a script that ends with "N passed, M failed"
UNIT_TESTS := wrappers mul_wide div log2 moments features lane ensemble trigger trigger_env model_store regs recorder injector
TOP_TESTS  := model stimulus top_small top_default
TOP_TESTS  += top_middle top_large
TESTS      := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: ci lint elab test formal coverage mutants accuracy clean $(addprefix lint-,$(BUILDS)) $(addprefix test-,$(TESTS))

# CI
# Every part runs to its end and leaves a log in build/logs, then one summary
# gives the verdicts and the closing "N passed, M failed" line. The default
# and small top-level sets run with coverage on, and the coverage report
# merges their data with the unit runs of coverage_units once all three are
# done, so no top-level model is built twice. The top-level builds are the
# longest chain, so they start first. Coverage and mutants run their own job
# pools, so they get a share of the cores here.
CI_PARTS := top_default top_small coverage mutants top_large top_middle \
  $(filter-out top_%,$(TESTS)) $(addprefix lint-,$(BUILDS)) elab formal

ci:
	@mkdir -p $(BUILD_DIR)/logs
	@$(MAKE) --no-print-directory -k $(addprefix run-,coverage_units $(CI_PARTS)) \
	  COVERAGE_JOBS=$${COVERAGE_JOBS:-3} MUTANT_JOBS=$${MUTANT_JOBS:-3} TB_JOBS=$${TB_JOBS:-4} \
	  FORMAL_JOBS=$${FORMAL_JOBS:-2} || true
	@bash dv/summary.sh $(BUILD_DIR)/logs $(CI_PARTS) | tee $(BUILD_DIR)/logs/summary.txt; \
	  exit $${PIPESTATUS[0]}

run-top_default run-top_small: export TB_COVERAGE := 1
run-coverage: run-coverage_units run-top_default run-top_small

run-%:
	@mkdir -p $(BUILD_DIR)/logs
	@bash dv/run_test.sh $* $(BUILD_DIR)/logs/$*.log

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

# COVERAGE (fails below 90 % of lines or branches, or on a cover point not hit)
coverage:
	bash dv/coverage/run.sh

# DECISION ACCURACY (default build, outside CI)
accuracy:
	bash dv/accuracy/run.sh

# MUTANTS (deliberate test bugs on copies)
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
