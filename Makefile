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
# Units whose borders synthesis keeps, so that the equivalence check can prove them one at a
# time, each with the others as black boxes.
SYNTH_UNITS    ?= cf_ingress cf_tagpipe cf_data cf_comp cf_decomp cf_mshr cf_wbuf cf_axim \
                  cf_maint cf_csr
# The layout and its gate-level runs take the slice at 64 sets through syn/cf_slice_layout.sv.
PNR_TOP        ?= cf_slice_layout
PNR_LIST       ?= syn/cf_slice_layout.f
PNR_CONFIG     ?= syn/config.mk
PNR_SDC        ?= syn/cf_slice_layout.sdc
PNR_DIR         = $(BUILD_DIR)/pnr
PNR_REPORTS     = $(PNR_DIR)/flow/reports/asap7/$(PNR_TOP)/base
PNR_LOGS        = $(PNR_DIR)/flow/logs/asap7/$(PNR_TOP)/base
PNR_NETLIST     = $(PNR_DIR)/flow/results/asap7/$(PNR_TOP)/base/6_final.v
EQCHECK_DIR     = $(BUILD_DIR)/eqcheck
# Gate-level runs: top-level tests on the routed netlist as TEST:SEED, and the reset check
# from unknown state on the synthesized and the routed one.
GATE_TESTS     ?= test_read_hit_raw:1 test_read_miss_fill:1 test_full_write_hit:1 \
                  test_partial_write_miss:1 test_size_grow:1 test_random:1 \
                  test_atomic_types_raw:1
GATE_DIR        = $(BUILD_DIR)/gate

# File lists name their files from CF_ROOT. A mutant run sets it to its own copy.
CF_ROOT := $(CURDIR)

export CF_ROOT MAKE JOBS TEST_TIMEOUT MUTANT_TIMEOUT

.PHONY: help ci lint test coverage elab model synth pnr pnr-layout eqcheck eqcheck-full eqcheck-layout gate \
        gate-reset gate-tests mutants formal clean run-build run-sim

help:
	@echo "make ci        lint, test, coverage, elab and mutants, as run by CI"
	@echo "make lint      Verilator and slang on the shipped builds, simulation and synthesis views"
	@echo "make test      every test of $(TEST_LIST) in the simulator and in Verilator"
	@echo "make coverage  line and branch coverage of $(COVERAGE_LIST) from the runs of make test"
	@echo "make elab      chip-rule elaboration of $(ELAB_TOP) (no latch, loop or bad net)"
	@echo "make model     the Murphi models of dv/protocol (not part of CI)"
	@echo "make synth     full-size synthesis of $(SYNTH_TOP) against $(SYNTH_SDC)"
	@echo "make pnr       layout of $(PNR_TOP) (64 sets) to GDS, with its sign-off figures (not in CI)"
	@echo "make eqcheck   equivalence of the full-size and the routed 64-set netlists with the RTL, unit by unit (not in CI)"
	@echo "make gate      top-level tests on the routed netlist and its reset from X (not in CI)"
	@echo "make mutants   every row of dv/mutants/table.tsv against its test"
	@echo "make formal    the proofs of dv/formal, each property with its result and depth"
	@echo "make clean     remove the build products of these targets"
	@echo "Products go to $(BUILD_DIR)/. JOBS=$(JOBS) runs in parallel."

# Every check runs even when an earlier one fails, and the target fails if any did.
ci:
	@$(MAKE) --no-print-directory -k lint test coverage elab mutants formal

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

# LAYOUT
# Synthesis, then the stock flow from floorplan to GDS, then the sign-off figures. Every run
# starts from an empty folder.
pnr:
	@test -f $(PNR_LIST) || { echo "pnr: $(PNR_LIST) is missing"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set, so the flow cannot be found"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@date +%s > $(PNR_DIR)/start
	@echo "pnr: synthesis of $(PNR_TOP), log in $(PNR_DIR)/synth.log"
	@$(call SYNTH_KEEP,$(PNR_TOP),$(PNR_LIST),$(SYNTH_SDC),$(PNR_DIR)/synth) > $(PNR_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/synth.log; echo "pnr: synthesis failed"; exit 1; }
	@$(MAKE) --no-print-directory pnr-layout
	@echo "pnr: $$(( ($$(date +%s) - $$(cat $(PNR_DIR)/start)) / 60 )) minutes from synthesis to the report"

# The layout alone, from the netlist of the last synthesis.
pnr-layout:
	@test -f $(PNR_DIR)/synth/$(PNR_TOP).v || { echo "pnr: $(PNR_DIR)/synth/$(PNR_TOP).v is missing"; exit 1; }
	@rm -rf $(PNR_DIR)/flow
	@echo "pnr: layout, log in $(PNR_DIR)/flow.log"
	@( $(call LAYOUT,$(PNR_CONFIG),$(PNR_DIR)/flow,$(PNR_DIR)/synth/$(PNR_TOP).v) ) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr: the layout flow failed"; exit 1; }
	@syn/layout_report.py $(PNR_REPORTS) $(PNR_LOGS) $(PNR_SDC) | tee $(PNR_DIR)/signoff.txt

# EQUIVALENCE
# The full-size netlist and the routed 64-set netlist against their RTL, unit by unit. Both
# run, and the target fails if either is not proved. The second needs a finished make pnr.
eqcheck:
	@$(MAKE) --no-print-directory -k eqcheck-full eqcheck-layout

eqcheck-full:
	@test -n "$(FLOW_HOME)" || { echo "eqcheck: FLOW_HOME is not set, so the PDK libraries cannot be found"; exit 1; }
	@rm -rf $(EQCHECK_DIR)/full_synth
	@mkdir -p $(EQCHECK_DIR)
	@echo "eqcheck: synthesis of $(SYNTH_TOP) at full size, log in $(EQCHECK_DIR)/full_synth.log"
	@$(call SYNTH_KEEP,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_SDC),$(EQCHECK_DIR)/full_synth) \
	  > $(EQCHECK_DIR)/full_synth.log 2>&1 \
	  || { tail -n 20 $(EQCHECK_DIR)/full_synth.log; echo "eqcheck: synthesis failed"; exit 1; }
	@$(call EQCHECK,$(SYNTH_TOP),$(EQCHECK_DIR)/full_synth,$(EQCHECK_DIR)/full)

eqcheck-layout:
	@test -f $(PNR_NETLIST) || { echo "eqcheck: $(PNR_NETLIST) is missing, run make pnr first"; exit 1; }
	@$(call EQCHECK,$(PNR_TOP),$(PNR_DIR)/synth,$(EQCHECK_DIR)/layout,$(PNR_NETLIST))

# GATE LEVEL
# Each test runs in all four slices of tb_cf_top on the routed netlist, and the reset check
# on both netlists. Both parts run, and the target fails if any run fails. Both need a
# finished make pnr.
gate:
	@$(MAKE) --no-print-directory -k gate-tests gate-reset

gate-tests:
	@test -f $(PNR_NETLIST) || { echo "gate: $(PNR_NETLIST) is missing, run make pnr first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@failed=0; \
	for run in $(GATE_TESTS); do \
	  test_name=$${run%%:*}; seed=$${run##*:}; \
	  mkdir -p $(GATE_DIR)/$$test_name; \
	  if ( $(call GATE_SIM_RUN,dv/gate/tb_cf_top_gate.f,tb_cf_top,$$seed,$(GATE_DIR)/$$test_name,$$test_name,$(PNR_NETLIST)) ) \
	       > $(GATE_DIR)/$$test_name/run.log 2>&1 && grep -q "^TEST PASSED" $(GATE_DIR)/$$test_name/run.log; then \
	    echo "gate: PASS $$test_name seed $$seed"; \
	  else \
	    echo "gate: FAIL $$test_name seed $$seed, log in $(GATE_DIR)/$$test_name/run.log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

gate-reset:
	@test -f $(PNR_DIR)/synth/$(PNR_TOP).v || { echo "gate: $(PNR_DIR)/synth/$(PNR_TOP).v is missing, run make pnr first"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "gate: $(PNR_NETLIST) is missing, run make pnr first"; exit 1; }
	@failed=0; \
	for netlist in synthesized:$(PNR_DIR)/synth/$(PNR_TOP).v routed:$(PNR_NETLIST); do \
	  kind=$${netlist%%:*}; file=$${netlist#*:}; \
	  mkdir -p $(GATE_DIR)/reset_$$kind; \
	  if ( $(call GATE_SIM_RUN,dv/gate/tb_cf_gate_reset.f,tb_cf_gate_reset,1,$(GATE_DIR)/reset_$$kind,reset,$$file) ) \
	       > $(GATE_DIR)/reset_$$kind/run.log 2>&1 && grep -q "^TEST PASSED" $(GATE_DIR)/reset_$$kind/run.log; then \
	    echo "gate: PASS reset from X on the $$kind netlist"; \
	  else \
	    tail -n 20 $(GATE_DIR)/reset_$$kind/run.log; \
	    echo "gate: FAIL reset from X on the $$kind netlist, log in $(GATE_DIR)/reset_$$kind/run.log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# MUTANTS
mutants:
	@dv/mutants/run.sh dv/mutants/table.tsv dv/mutants/waivers.tsv dv/mutants/equivalent.tsv \
	  $(BUILD_DIR)/mutants

# FORMAL
# Proofs of dv/formal/jobs.tsv with SymbiYosys, FORMAL_JOBS side by side (all cores by
# default). CI runs it last, alone on the machine. Under other heavy load a job can reach
# FORMAL_TIMEOUT, which then fails the target.
formal:
	@dv/formal/run.sh $(BUILD_DIR)/formal

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,lint test coverage elab model synth pnr eqcheck gate mutants formal)
