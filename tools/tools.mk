# Tool commands and options, included by the top Makefile. Variables $(1) to $(7) of the
# simulator macros are the file list, top module, seed, run folder, test name, build folder
# and the module that starts from random state. A build takes its folder as $(4).

# SIMULATOR
# Poppy compiles and runs in one step. The build step only checks that the testbench
# compiles, so that a compile error is told apart from a failing run. SIM2 starts every
# instance of $(7) from random two-state values drawn from the seed and keeps assertions.
SIM_FLAGS       ?= --timescale 1ns/1ps
SIM_BUILD        = cd $(4) && poppy sim --lint-only $(SIM_FLAGS) -F $(1) --top $(2)
SIM_RUN          = cd $(4) && poppy sim $(SIM_FLAGS) -F $(1) --top $(2) --seed $(3) +seed=$(3) +test=$(5) +cf_root=$(CF_ROOT)
SIM2_BUILD       = $(SIM_BUILD)
SIM2_RUN         = $(SIM_RUN) --two-state=random:$(3) --two-state-module $(7)

# GATE LEVEL
# A netlist runs in four states on the kit's cell models with their specify blocks off.
# $(1) file list, $(2) top, $(3) seed, $(4) run folder, $(5) test, $(6) netlist.
GATE_SIM_RUN     = cd $(4) && CF_NETLIST=$(abspath $(6)) poppy sim $(SIM_FLAGS) -nospecify \
                   -F $(abspath $(1)) --top $(2) --seed $(3) +seed=$(3) +test=$(5) +cf_root=$(CF_ROOT)

# VERILATOR
# One build serves every test of a top. The C++ is split into many files compiled in
# parallel, at -O1, which g++ compiles about five times faster than -Os on the large test
# processes. Code that runs once (the __Slow files) is compiled without optimization.
VERILATOR       ?= verilator
VERILATOR_JOBS  ?= $(JOBS)
# Loops are unrolled only when short, which keeps the C++ of the testbench models small.
VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --unroll-count 4 --unroll-stmts 200 \
                   --timescale 1ns/1ps --x-assign unique --x-initial unique \
                   --output-split 20000 --output-split-cfuncs 5000 \
                   -j $(VERILATOR_JOBS) -O1 \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VERILATOR_BUILD  = $(VERILATOR) $(VERILATOR_FLAGS) -F $(1) --top-module $(2) \
                   -Mdir $(4)/obj --prefix Vtb
# Verilator stops at the first error by default. The raised limit lets a test log every
# failing check, as the simulator does. Below the limit an assertion of the RTL no longer ends
# the run or sets the exit status, so the run fails on any %Error line of its log.
VERILATOR_ERRORS ?= 1000
VERILATOR_RUN    = cd $(4) && $(6)/obj/Vtb +verilator+seed+$(3) +verilator+rand+reset+2 \
                   +verilator+error+limit+$(VERILATOR_ERRORS) +seed=$(3) +test=$(5) \
                   +cf_root=$(CF_ROOT) > verilator_run.log 2>&1; status=$$?; \
                   cat verilator_run.log; \
                   if grep -q '%Error' verilator_run.log; then exit 1; fi; exit $$status

# LINT
# $(1) file list, $(2) top module (empty for a library list), $(3) more options or files.
# The synthesis view adds the port declarations of the PDK macros.
LINT_VERILATOR   = $(VERILATOR) --lint-only -Wall --assert rtl/lint/verilator.vlt \
                   $(if $(2),--top-module $(2)) $(3) -F $(1)
# Casts to a width parameter are useless only in the configurations where the widths meet.
LINT_SLANG       = slang --quiet -Wextra -Werror -Wno-useless-cast $(if $(2),--top $(2)) $(3) -F $(1)
LINT_MACROS      = rtl/lint/asap7_macros.sv
# Signals read only by assertions are unused once SYNTHESIS drops the assertions, so the
# synthesis view does not report unused signals; the simulation view does.
LINT_VERILATOR_SYNTHESIS = +define+SYNTHESIS -Wno-UNUSEDSIGNAL $(LINT_MACROS)
LINT_SLANG_SYNTHESIS     = -DSYNTHESIS $(LINT_MACROS)

# ELABORATION
# Lint with chip rules on the synthesis view: no latch, loop, undriven or multiply driven
# net. The clock gate is the one intended latch and stays a black box.
ELAB_TOOL        = gatesyn lint
ELAB_FLAGS       = --rules chip --no-latches --blackbox cf_clock_gate \
                   --ours $(LINT_MACROS) --empty-blackboxes
ELAB             = $(ELAB_TOOL) --top $(1) $(ELAB_FLAGS) -F $(2)

# SYNTHESIS
# ASAP7 slow corner, RVT. Cells to avoid follow the platform config.
ASAP7_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS       = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                     OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                     SIMPLE_RVT_SS_nldm_211120.lib.gz,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group))
SYNTH_MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)
SYNTH_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF*
SYNTH_ENV        = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
                   SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_UNITS="$(SYNTH_UNITS)"
SYNTH            = $(SYNTH_ENV) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)
SYNTH_VERSION    = gatesyn --version

# The same synthesis for the layout and the equivalence check keeps its netlist whatever the
# slack, because the routed design is what is signed off.
SYNTH_KEEP       = $(SYNTH_ENV) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) keep

# LAYOUT
# $(1) flow config, $(2) flow work folder, $(3) netlist. The stock flow runs every stage on
# laypnr.
LAYOUT_CORES    ?= 4
LAYOUT_TOOL      = laypnr
LAYOUT           = command -v $(LAYOUT_TOOL) > /dev/null \
                   || { echo "pnr: $(LAYOUT_TOOL) is not on PATH"; exit 1; }; \
                   $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
                   SYNTH_NETLIST_FILES=$(abspath $(3)) \
                   OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=$(LAYOUT_CORES)

# EQUIVALENCE
# $(1) top, $(2) folder of a synthesis with units (SYNTH_UNITS), $(3) run folder, $(4) for a
# routed netlist its file. tools/eqcheck.sh writes the reference of each unit and its job,
# runs EQCHECK_PARALLEL jobs at a time and passes on exit 0 of every job only.
# Two jobs of two threads and 6 GB each leave the shared machine room. The longest job,
# cf_data at full size, took 1,603 s in a run beside a layout and eight simulations, and
# once gave no verdict at 3,600 s on a loaded machine, so the wall budget is 5,400 s. The
# memory budget stops a run that would otherwise take the machine's last memory, and such a
# stop fails like any run without a verdict.
EQCHECK_WALL     ?= 5400
EQCHECK_RSS      ?= 6
EQCHECK_THREADS  ?= 2
EQCHECK_PARALLEL ?= 2
EQCHECK          = EQCHECK_UNITS="$(SYNTH_UNITS)" EQCHECK_LIBS="$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" \
                   EQCHECK_WALL=$(EQCHECK_WALL) EQCHECK_RSS=$(EQCHECK_RSS) \
                   EQCHECK_THREADS=$(EQCHECK_THREADS) EQCHECK_PARALLEL=$(EQCHECK_PARALLEL) \
                   tools/eqcheck.sh $(1) $(2) $(3) $(4)

# MODEL CHECKING
RUMUR           ?= rumur
MODEL_CC        ?= gcc -O2 -mcx16

# COVERAGE
# Every Verilator build counts line and branch coverage of the RTL and the covergroups of
# the testbench, and every run leaves coverage.dat in its run folder. The testbench's own
# lines and branches are turned off in the build to keep it small.
VERILATOR_COVERAGE_FLAGS = --coverage-line --coverage-user $(CF_ROOT)/dv/coverage/testbench.vlt
VERILATOR_BUILD         += $(VERILATOR_COVERAGE_FLAGS)
VERILATOR_COVERAGE      ?= verilator_coverage
