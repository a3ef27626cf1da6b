include tools/tools.mk
-include dv/protocol/model.mk

SHELL       := bash
.SHELLFLAGS := -o pipefail -c

BUILD_DIR      ?= build
JOBS           ?= $(shell nproc)
TEST_LIST      ?= dv/tests/tests.list
TEST_TIMEOUT   ?= 900
MUTANT_TIMEOUT ?= 600
# Unit lists such as cf_comp.f are subsets of cf_slice.f whose tops take their structs from
# a testbench, so the shipped builds linted are the common pieces and the slice.
LINT_LISTS     ?= rtl/cf_common.f rtl/cf_slice.f
ELAB_TOP       ?= cf_slice
ELAB_LIST      ?= rtl/cf_slice.f
SYNTH_TOP      ?= cf_slice
SYNTH_LIST     ?= rtl/cf_slice.f
SYNTH_SDC      ?= syn/cf_slice.sdc

# File lists name their files from CF_ROOT. A mutant run sets it to its own copy.
CF_ROOT := $(CURDIR)

export CF_ROOT MAKE JOBS TEST_TIMEOUT MUTANT_TIMEOUT

.PHONY: help ci lint test coverage elab model synth mutants clean run-build run-sim

help:
	@echo "make ci        lint, test, coverage, elab and mutants, as run by CI"
	@echo "make lint      Verilator and slang on the shipped builds, simulation and synthesis views"
	@echo "make test      every test of $(TEST_LIST) in the simulator and in Verilator"
	@echo "make coverage  line and branch coverage of $(COVERAGE_LIST) from the runs of make test"
	@echo "make elab      chip-rule elaboration of $(ELAB_TOP) (no latch, loop or bad net)"
	@echo "make model     the Murphi models of dv/protocol (not part of CI)"
	@echo "make synth     full-size synthesis of $(SYNTH_TOP) against $(SYNTH_SDC)"
	@echo "make mutants   every row of dv/mutants/table.tsv against its test"
	@echo "make clean     remove the build products of these targets"
	@echo "Products go to $(BUILD_DIR)/. JOBS=$(JOBS) runs in parallel."

# Every check runs even when an earlier one fails, and the target fails if any did.
ci:
	@$(MAKE) --no-print-directory -k lint test coverage elab mutants

# LINT
# A list named after a module is linted with that module as top. Others are libraries.
lint: $(patsubst rtl/%.f,lint-%,$(LINT_LISTS))
	@test -n "$(LINT_LISTS)" || { echo "lint: no rtl/*.f file list"; exit 1; }
	@echo "lint: $(words $(LINT_LISTS)) file lists clean"

lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint: rtl/$*.f"
	@$(call LINT_VERILATOR,rtl/$*.f,$(if $(wildcard rtl/$*.sv),$*),) \
	  > $(BUILD_DIR)/lint/$*.verilator.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$*.verilator.log; exit 1; }
	@$(call LINT_VERILATOR,rtl/$*.f,$(if $(wildcard rtl/$*.sv),$*),$(LINT_VERILATOR_SYNTHESIS)) \
	  > $(BUILD_DIR)/lint/$*.verilator-synthesis.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$*.verilator-synthesis.log; exit 1; }
	@$(call LINT_SLANG,rtl/$*.f,$(if $(wildcard rtl/$*.sv),$*),) \
	  > $(BUILD_DIR)/lint/$*.slang.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$*.slang.log; exit 1; }
	@$(call LINT_SLANG,rtl/$*.f,$(if $(wildcard rtl/$*.sv),$*),$(LINT_SLANG_SYNTHESIS)) \
	  > $(BUILD_DIR)/lint/$*.slang-synthesis.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$*.slang-synthesis.log; exit 1; }

# TESTS
test:
	@dv/run_tests.sh $(TEST_LIST) $(BUILD_DIR)/test

# One build or run of one test, called by dv/run_one.sh. SIMULATOR is SIM, SIM2 or
# VERILATOR. A run takes the build in BUILT_DIR when one is given, and its own otherwise.
run-build:
	@$(call $(SIMULATOR)_BUILD,$(abspath $(LIST)),$(TOP),$(SEED),$(abspath $(or $(BUILT_DIR),$(RUN_DIR))))

run-sim:
	@$(call $(SIMULATOR)_RUN,$(abspath $(LIST)),$(TOP),$(SEED),$(abspath $(RUN_DIR)),$(TEST),$(abspath $(or $(BUILT_DIR),$(RUN_DIR))),$(DUT))

# COVERAGE
# Taken from the Verilator runs that make test left in $(BUILD_DIR)/test, with no build of
# its own.
COVERAGE_LIST          ?= rtl/cf_slice.f
COVERAGE_EXCLUSIONS    ?= dv/coverage/exclusions.tsv
COVERAGE_LINE_TARGET   ?= 90
COVERAGE_BRANCH_TARGET ?= 90

coverage:
	@python3 dv/coverage/report.py --tests $(BUILD_DIR)/test --out $(BUILD_DIR)/coverage \
	  --list $(COVERAGE_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
	  --tool $(VERILATOR_COVERAGE)

# ELABORATION
elab:
	@test -f $(ELAB_LIST) || { echo "elab: $(ELAB_LIST) is missing, so $(ELAB_TOP) cannot be elaborated"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	@$(call ELAB,$(ELAB_TOP),$(ELAB_LIST)) > $(BUILD_DIR)/elab/$(ELAB_TOP).log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$(ELAB_TOP).log; echo "elab: $(ELAB_TOP) failed"; exit 1; }
	@echo "elab: $(ELAB_TOP) clean"

# MODEL CHECKING
# The model target and its runs are defined in dv/protocol/model.mk.

FORCE:

# SYNTHESIS
synth:
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) is missing"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, so the PDK libraries cannot be found"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth
	@$(call SYNTH,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_SDC),$(BUILD_DIR)/synth) \
	  2>&1 | tee $(BUILD_DIR)/synth/$(SYNTH_TOP).log

# MUTANTS
mutants:
	@dv/mutants/run.sh dv/mutants/table.tsv dv/mutants/waivers.tsv $(BUILD_DIR)/mutants

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,lint test coverage elab model synth mutants)
