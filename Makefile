# Keady-VPU build and test

SHELL       := /bin/bash
BUILD       ?= build
TOP         := kdy_vpu
FILELIST    := rtl/kdy_vpu.f

# Job counts follow the cores that nproc reports, which taskset limits
CORES       := $(shell nproc)
at_most      = $(shell echo $$(( $(1) < $(2) ? $(1) : $(2) )))
JOBS        ?= $(CORES)
export JOBS
VERILATOR   ?= verilator
SLANG       ?= slang
SBY         ?= sby

# Formal front end and the solvers that the proofs name
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla

# Compiler cache of the C++ builds, kept in the build folder; it is keyed on
# the preprocessed source and the compiler options, and paths under the tree
# are hashed relative to it, so that every mutant copy shares one entry
CCACHE                := ccache
export OBJCACHE       := $(CCACHE)
export CCACHE_DIR     := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

# Tool-specific commands (synthesis, simulator, equivalence) live in tools/
include tools/flow.mk

# Each folder of dv/unit with a file list is a testbench
UNIT_TESTS  := $(sort $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))

.DEFAULT_GOAL := all

.PHONY: all ci ci-test tools-check lint test elab synth synth-unit pnr pnr-budget formal model mutants clean flatlist unit-tests top-tests model-test unit-tests-sim top-tests-harness top-tests-sim top-tests-golden coverage coverage-report release-test

all: lint test elab

# Everything CI runs
# Lint and elaboration run beside the tests, and every stage runs even when
# another fails. The mutants and the proofs each run alone afterwards,
# because their time limits are wall clock: beside the tests, mutant runs
# that end late in the top-level list overran theirs.
# The coverage figures come from the Verilator builds of make test, so CI
# only merges and reports them once the tests end.
ci: tools-check
	@rc=0; \
	$(MAKE) --no-print-directory -k -j$(call at_most,3,$(CORES)) ci-test lint elab || rc=1; \
	$(MAKE) --no-print-directory mutants || rc=1; \
	$(MAKE) --no-print-directory formal || rc=1; \
	if [ $$rc -ne 0 ]; then echo "ci: FAIL"; exit 1; fi
	@echo "ci: PASS"

ci-test: test
	@$(MAKE) --no-print-directory coverage-report

# Fail early when a tool of the flow is missing
tools-check:
	@for tool in $(VERILATOR) $(SLANG) $(CCACHE) $(FORMAL_TOOLS) $(FLOW_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "tools-check: missing $$tool"; exit 1; }; \
	done
	@echo "tools-check: PASS"

# Flatten the nested file lists for tools that take one level only
$(BUILD)/$(TOP).flat.f: $(FILELIST) $(wildcard rtl/*/*.f)
	@mkdir -p $(BUILD)
	@scripts/flatten_f.sh $(FILELIST) > $@

flatlist: $(BUILD)/$(TOP).flat.f

# Lint every shipped build: the behavioral RAM model and the ASAP7 macro mapping
lint: $(BUILD)/$(TOP).flat.f
	@echo "lint: verilator -Wall ($(TOP))"
	$(VERILATOR) --lint-only -Wall -f $(FILELIST) --top-module $(TOP)
	@echo "lint: verilator -Wall ($(TOP), KDY_ASAP7)"
	$(VERILATOR) --lint-only -Wall -DKDY_ASAP7 -f $(FILELIST) rtl/ram/fakeregfile_64x64.v --top-module $(TOP)
	@echo "lint: slang ($(TOP))"
	$(SLANG) --quiet -Irtl/include -f $(BUILD)/$(TOP).flat.f --top $(TOP)
	@echo "lint: slang ($(TOP), KDY_ASAP7)"
	$(SLANG) --quiet -DKDY_ASAP7 -Irtl/include -f $(BUILD)/$(TOP).flat.f rtl/ram/fakeregfile_64x64.v --top $(TOP)
	@echo "lint: PASS"

# Elaborate the whole design with the chip rules
elab: $(BUILD)/$(TOP).flat.f
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD)
	@echo "elab: PASS"

# Unit testbenches, model self-test and the whole top-level list in
# Verilator, the unit testbenches and the simulator's CI share of the list on
# the simulator named in tools/, and the golden set once its harness is built
test:
	@mkdir -p $(BUILD)
	@rm -rf $(COVERAGE_DATA)
	@$(MAKE) --no-print-directory -j$(call at_most,6,$(CORES)) \
	  top-tests top-tests-golden top-tests-sim unit-tests unit-tests-sim model-test
	@echo "test: PASS"

# The golden set runs on the harness of top-tests beside the list
top-tests-golden: top-tests-harness
	@$(MAKE) --no-print-directory golden GOLDEN_HARNESS_BUILT=1

# A unit testbench that reads vectors finds them at +vectors=
UNIT_VECTORS = $(abspath $(BUILD))/unit/$(1).vectors

# Generate the vectors here, so that the unit and simulator runs share one copy
unit-tests: $(call UNIT_VECTORS,fma) $(call UNIT_VECTORS,cvt)
	@mkdir -p $(BUILD)/unit
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-test-,$(UNIT_TESTS))

# A second run of a unit testbench with the options given here
UNIT_SECOND_RUN_adr := +index_vstart

# Compile jobs of each unit testbench build
UNIT_BUILD_JOBS ?= $(call at_most,2,$(CORES))

# The second run's counters stay out of the coverage figures. The main loop
# of dv/unit/unit_main.cpp fails a run in which any assertion fired, also
# under a raised error limit.
unit-test-%:
	@echo "unit test: $*"
	@mkdir -p $(COVERAGE_DATA) $(BUILD)/unit
	@$(VERILATOR) --cc --exe --build --timing --assert $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  -j $(UNIT_BUILD_JOBS) -f dv/unit/$*/tb.f dv/unit/unit_main.cpp -CFLAGS -DKDY_UNIT_TOP=Vtb_$* \
	  --top-module tb_$* -Mdir $(BUILD)/unit/$* \
	  >$(BUILD)/unit_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*.build.log; exit 1; }
	@$(BUILD)/unit/$*/Vtb_$* +vectors=$(call UNIT_VECTORS,$*) \
	  +verilator+coverage+file+$(COVERAGE_DATA)/unit_$*.dat > $(BUILD)/unit_$*.log 2>&1 \
	  || { tail -20 $(BUILD)/unit_$*.log; exit 1; }
	@grep PASS $(BUILD)/unit_$*.log | tail -1
	@if [ -n "$(UNIT_SECOND_RUN_$*)" ]; then \
	  echo "unit test: $* $(UNIT_SECOND_RUN_$*)"; \
	  $(BUILD)/unit/$*/Vtb_$* +seed=2 $(UNIT_SECOND_RUN_$*) \
	    +verilator+coverage+file+$(abspath $(COVERAGE))/unit_$*_second.dat > $(BUILD)/unit_$*_second.log 2>&1 \
	    || { tail -20 $(BUILD)/unit_$*_second.log; exit 1; }; \
	  grep PASS $(BUILD)/unit_$*_second.log || exit 1; \
	fi

# Python packages of the checks, in a venv of the build folder
PYTHON_VENV := $(BUILD)/venv
PYTHON      := $(PYTHON_VENV)/bin/python

$(PYTHON_VENV)/.installed: dv/requirements.txt
	@echo "venv: installing dv/requirements.txt"
	@python3 -m venv $(PYTHON_VENV)
	@$(PYTHON_VENV)/bin/pip install --quiet -r dv/requirements.txt \
	  || { echo "venv: FAIL cannot install dv/requirements.txt"; exit 1; }
	@touch $@

# FMA vectors with softfloatpy results
FMA_SEED    ?= 1
FMA_VECTORS ?= 100000

$(call UNIT_VECTORS,fma): dv/unit/fma/gen_vectors.py dv/fp_formats.py $(PYTHON_VENV)/.installed
	@mkdir -p $(dir $@)
	$(PYTHON) dv/unit/fma/gen_vectors.py --seed $(FMA_SEED) --count $(FMA_VECTORS) $@

unit-test-fma: $(call UNIT_VECTORS,fma)

# Converter vectors with softfloatpy results: every 8- and 16-bit source,
# random wider ones
CVT_SEED ?= 1

$(call UNIT_VECTORS,cvt): dv/unit/cvt/gen_vectors.py dv/fp_formats.py $(PYTHON_VENV)/.installed
	@mkdir -p $(dir $@)
	$(PYTHON) dv/unit/cvt/gen_vectors.py --seed $(CVT_SEED) $@

unit-test-cvt: $(call UNIT_VECTORS,cvt)

model-test: $(PYTHON_VENV)/.installed
	@mkdir -p $(BUILD)/model
	g++ -std=c++17 -O2 -Wall -Idv/model dv/model/*.cpp -o $(BUILD)/model/test_model
	$(BUILD)/model/test_model
	g++ -std=c++17 -O2 -Wall -Idv/model dv/model/fpcheck/fp_driver.cpp dv/model/kdy_softfp.cpp \
	  -o $(BUILD)/model/fp_driver
	$(PYTHON) dv/model/fpcheck/check_fp.py $(BUILD)/model/fp_driver

top-tests-harness:
	VERILATOR="$(TEST_VERILATOR)" JOBS=$(JOBS) BUILD_ONLY=1 dv/tb/run_tests.sh $(BUILD)/tb

top-tests: top-tests-harness
	COVERAGE_DIR=$(COVERAGE_DATA) VERILATOR="$(TEST_VERILATOR)" JOBS=$(JOBS) HARNESS_BUILT=1 \
	  dv/tb/run_tests.sh $(BUILD)/tb

unit-tests-sim: $(call UNIT_VECTORS,fma) $(call UNIT_VECTORS,cvt)
	@set -e; for t in $(UNIT_TESTS); do \
	  echo "unit test on the simulator: $$t"; \
	  $(call SIM_UNIT_TEST,$$t,1) +vectors=$(call UNIT_VECTORS,$$t) > $(BUILD)/unit_sim_$$t.log 2>&1 || { tail -20 $(BUILD)/unit_sim_$$t.log; exit 1; }; \
	  grep -q PASS $(BUILD)/unit_sim_$$t.log; \
	  tail -1 $(BUILD)/unit_sim_$$t.log; \
	done

# The simulator runs the tests that SIM_CI_TESTS names in CI, and
# release-test runs the rest of the list
SIM_CI_TESTS := dv/tb/sim_ci_tests.txt

top-tests-sim:
	TEST_ONLY=$(SIM_CI_TESTS) $(SIM_TOP_TESTS)

# Tests of every release beyond CI (outside CI)
release-test:
	TEST_SKIP=$(SIM_CI_TESTS) $(SIM_TOP_TESTS)
	@echo "release-test: PASS"

# Line and branch coverage of the top-level list and the unit testbenches,
# with the test plan's cover points; dv/tb/README.rst says how they are
# counted. Every Verilator build of the tests counts coverage, so that one
# build serves both the test run and these figures.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE       := $(BUILD)/coverage
COVERAGE_DATA   = $(abspath $(COVERAGE))/data
COVERAGE_FLAGS := --coverage-line --coverage-user
TEST_VERILATOR  = $(VERILATOR) $(COVERAGE_FLAGS)
COVERAGE_RUNS   = $(shell sed -e 's/[[:space:]].*//' -e '/^\#/d' -e '/^$$/d' dv/tb/tests.txt) \
                  $(addprefix unit_,$(UNIT_TESTS))

# Run the Verilator tests alone, then report
coverage: $(BUILD)/$(TOP).flat.f $(call UNIT_VECTORS,fma) $(call UNIT_VECTORS,cvt)
	@rm -rf $(COVERAGE_DATA)
	@$(MAKE) --no-print-directory -j2 unit-tests top-tests
	@$(MAKE) --no-print-directory coverage-report

# Merge the data of the last coverage run and report it
coverage-report: $(BUILD)/$(TOP).flat.f
	@for run in $(COVERAGE_RUNS); do \
	  test -f $(COVERAGE_DATA)/$$run.dat \
	    || { echo "coverage: FAIL no data of $$run (run make test or make coverage first)"; exit 1; }; \
	done
	@cat $(BUILD)/$(TOP).flat.f $(foreach unit,$(UNIT_TESTS),dv/unit/$(unit)/tb.f) \
	  | grep '^rtl/' | sort -u > $(COVERAGE)/sources.f
	@echo "coverage: merging $(words $(COVERAGE_RUNS)) data files"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE)/merged.dat $(patsubst %,$(COVERAGE_DATA)/%.dat,$(COVERAGE_RUNS))
	@rm -rf $(COVERAGE)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE)/annotated --annotate-min 1 $(COVERAGE)/merged.dat >/dev/null
	@set -o pipefail; scripts/coverage_report.py $(COVERAGE)/merged.dat --sources $(COVERAGE)/sources.f \
	  --exclusions dv/tb/coverage_exclusions.txt --runs $(patsubst %,$(COVERAGE_DATA)/%.dat,$(COVERAGE_RUNS)) \
	  | tee $(COVERAGE)/report.txt

# Generated programs on the ISA simulator and the design; the CI set reuses
# the harness that top-tests built, and its counters stay out of the
# coverage figures
.PHONY: golden golden-full

golden:
	VERILATOR="$(TEST_VERILATOR)" COVERAGE_DIR=$(abspath $(BUILD))/golden/coverage \
	  HARNESS_BUILT=$(GOLDEN_HARNESS_BUILT) \
	  dv/golden/run.py $(BUILD)/golden --harness $(BUILD)/tb --set ci

golden-full:
	VERILATOR="$(TEST_VERILATOR)" COVERAGE_DIR=$(abspath $(BUILD))/golden-full/coverage \
	  dv/golden/run.py $(BUILD)/golden-full --harness $(BUILD)/tb --set full

# Whole-design synthesis and timing at the slow corner (outside CI)
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)
	@echo "synth: PASS"

# One unit on its own at the slow corner (outside CI), against its own
# constraints, for example
#   make synth-unit UNIT=kdy_fpu_fma UNIT_FILES=rtl/fpu/fpu.f UNIT_AREA=12000
#   make synth-unit UNIT=kdy_div UNIT_FILES="rtl/arith/arith.f rtl/div/div.f" \
#     UNIT_SDC=syn/kdy_unit.sdc UNIT_AREA=6000
UNIT       ?= kdy_fpu_fma
UNIT_FILES ?= rtl/fpu/fpu.f
UNIT_AREA  ?= 12000
UNIT_SDC   ?= syn/$(UNIT).sdc
UNIT_DIR    = $(BUILD)/synth-$(UNIT)

synth-unit:
	@mkdir -p $(UNIT_DIR)
	@printf '+incdir+rtl/include\n-f %s\n' $(UNIT_FILES) > $(UNIT_DIR)/files.f
	$(call SYNTH_UNIT_CMD,$(UNIT),$(UNIT_DIR)/files.f,$(UNIT_SDC),$(UNIT_DIR),$(UNIT_AREA))
	@echo "synth-unit: PASS"

# Unit-by-unit layout at both corners (outside CI); syn/pnr/README.rst
# lists the units, for example
#   make pnr -j3
#   make pnr PNR_UNIT=kdy_axi
PNR_UNITS ?= kdy_dsp kdy_seq kdy_vrf kdy_prm kdy_adr kdy_ldu kdy_stu kdy_axi kdy_pfu \
             kdy_mul kdy_div kdy_aes kdy_alu kdy_fpu_fma kdy_fpu_div kdy_fpu
PNR_UNIT  ?=
PNR_RUN    = $(if $(PNR_UNIT),$(PNR_UNIT),$(PNR_UNITS))
PNR_DIR    = $(BUILD)/pnr

# Split points of the nets between units, written into syn/pnr/kdy_unit.sdc
# from the port timing of each unit synthesized alone
PNR_BUDGET_UNITS := kdy_dsp kdy_seq kdy_vrf kdy_alu kdy_fpu kdy_prm kdy_adr kdy_ldu kdy_stu kdy_axi \
                    kdy_pfu
PNR_BUDGET_DIR    = $(BUILD)/pnr-budget

pnr-budget: $(addprefix pnr-budget-,$(PNR_BUDGET_UNITS))
	python3 syn/pnr/budget.py $(PNR_BUDGET_DIR)
	@echo "pnr-budget: PASS"

pnr-budget-%:
	@mkdir -p $(PNR_BUDGET_DIR)/$*
	@echo "pnr-budget: $* synthesis"
	@$(call PNR_BUDGET_SYNTH_CMD,$*,$(PNR_BUDGET_DIR)/$*,$(or $(PNR_MACROS_$*),0))
	@echo "pnr-budget: $* port timing"
	@PORT_UNIT=$* PORT_NETLIST=$(abspath $(PNR_BUDGET_DIR))/$*/$*.v \
	  PORT_LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM PORT_OUT=$(PNR_BUDGET_DIR)/$*.txt \
	  sta -no_init -exit syn/pnr/port_timing.tcl > $(PNR_BUDGET_DIR)/$*.log 2>&1 \
	  && grep -q '^port timing: $* written' $(PNR_BUDGET_DIR)/$*.log \
	  || { tail -20 $(PNR_BUDGET_DIR)/$*.log; exit 1; }

# Macros that each unit must hold
PNR_MACROS_kdy_axi := 2

# Sub-block instances that a unit holds as macros in its layout
PNR_LAYOUT_MACROS_kdy_alu := 3
PNR_LAYOUT_MACROS_kdy_fpu := 3

# Units past 40,000 cells hold their result paths as laid-out sub-blocks
PNR_BLOCKS_kdy_alu := kdy_mul kdy_div kdy_aes
PNR_BLOCKS_kdy_fpu := kdy_fpu_fma kdy_fpu_div
PNR_SUB_BLOCKS     := $(sort $(PNR_BLOCKS_kdy_alu) $(PNR_BLOCKS_kdy_fpu))

# Lay out the sub-blocks before their pipe
# PNR_KEEP_BLOCKS=1 lays out the pipe alone over the sub-block views already
# in PNR_DIR, for a pipe whose sub-blocks have not changed.
PNR_KEEP_BLOCKS ?= 0
ifneq ($(PNR_KEEP_BLOCKS),1)
pnr-unit-kdy_alu: $(addprefix pnr-unit-,$(PNR_BLOCKS_kdy_alu))
pnr-unit-kdy_fpu: $(addprefix pnr-unit-,$(PNR_BLOCKS_kdy_fpu))
endif

pnr:
	@for tool in $(PNR_TOOLS) klayout; do \
	  command -v $$tool >/dev/null || { echo "pnr: missing $$tool"; exit 1; }; \
	done
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: FLOW_HOME has no asap7 platform"; exit 1; }
	@set -o pipefail; rc=0; $(MAKE) --no-print-directory -k $(addprefix pnr-unit-,$(PNR_RUN)) || rc=1; \
	  python3 syn/pnr/report.py $(addprefix $(PNR_DIR)/,$(PNR_RUN)) | tee $(PNR_DIR)/summary.rpt || rc=1; \
	  if [ $$rc -ne 0 ]; then echo "pnr: FAIL"; exit 1; fi
	@echo "pnr: PASS"

pnr-unit-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: $* synthesis"
	@$(call PNR_SYNTH_CMD,$*,$(PNR_DIR)/$*,$(or $(PNR_LAYOUT_MACROS_$*),$(PNR_MACROS_$*),0),$(PNR_BLOCKS_$*))
	@echo "pnr: $* layout"
	@$(call PNR_FLOW_CMD,$*,$(PNR_DIR)/$*,$(PNR_BLOCKS_$*),$(filter $*,$(PNR_SUB_BLOCKS)))
	@echo "pnr: $* done in $$(cut -d' ' -f2 $(PNR_DIR)/$*/runtime.txt) s"

# Deliberate one-line faults, each on a copy of the tree
# MUTANT_JOBS copies run at once, and each copy of a top-level row builds the
# harness and runs its tests MUTANT_TEST_JOBS at a time. Their product stays
# within the cores, because each row has a wall-clock limit.
MUTANT_UNITS     ?= adr,alu,axi,div,dsp,fpu,ldu,mul,pfu,prm,ram,seq,stu,vrf
MUTANT_JOBS      ?= $(JOBS)
MUTANT_TEST_JOBS ?= 1
MUTANT_IDS       ?=

mutants:
	MUTANT_UNIT_BUILD='$(MUTANT_UNIT_BUILD)' MUTANT_UNIT_TEST='$(MUTANT_UNIT_TEST)' \
	  MUTANT_TOP_TEST='$(MUTANT_TOP_TEST)' \
	  scripts/mutants/run.py dv/mutants/mutants.tsv --units $(MUTANT_UNITS) --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Formal checks of the scoreboard, the reorder buffer and the load unit's
# write answer; an undecided or timed-out proof fails the target
FORMAL_TASKS := kdy_seq:bmc kdy_seq:prove kdy_rob:bmc kdy_rob:prove \
                kdy_ldu:prove kdy_ldu:cond kdy_ldu:bmc kdy_ldu:cover

# Tasks run side by side, each on one core, and every task runs even when
# another fails
FORMAL_JOBS ?= $(call at_most,4,$(CORES))

formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-task-,$(subst :,.,$(FORMAL_TASKS)))
	@echo "formal: PASS"

formal-task-%:
	@task=$*; echo "formal: $${task/./:}"; \
	  cd formal && $(SBY) -f -d $(abspath $(BUILD))/formal/$${task/./_} $${task%%.*}.sby $${task##*.}

# Ordering models (outside CI)
model:
	model/run.sh $(BUILD)/model-check

.PHONY: equiv gate-test gate-reset

# Equivalence of every unit netlist that the layout run leaves with its RTL
# (outside CI); EQUIV_NETLIST=synth takes the synthesized netlists instead.
# The two pipes keep their laid-out sub-blocks as boxes, which the sub-blocks'
# own proofs cover.
EQUIV_UNITS   ?= kdy_dsp kdy_seq kdy_vrf kdy_prm kdy_adr kdy_ldu kdy_stu kdy_axi kdy_pfu \
                 kdy_mul kdy_div kdy_aes kdy_alu kdy_fpu_fma kdy_fpu_div kdy_fpu
EQUIV_NETLIST ?= routed
PNR_DIR       ?= $(BUILD)/pnr
EQUIV_ROUTED   = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
EQUIV_SYNTH    = $(PNR_DIR)/$(1)/synth/$(1).v
EQUIV_STAGES   = $(PNR_DIR)/$(1)/synth/stages
EQUIV_FILE     = $(if $(filter synth,$(EQUIV_NETLIST)),$(EQUIV_SYNTH),$(EQUIV_ROUTED))

equiv:
	@failed=""; \
	$(foreach unit,$(EQUIV_UNITS),$(call EQUIV_UNIT_CMD,$(unit),$(call EQUIV_FILE,$(unit)),$(call EQUIV_STAGES,$(unit)),$(BUILD)/equiv/$(unit),$(PNR_BLOCKS_$(unit))) \
	  || failed="$$failed $(unit)"; ) \
	if [ -n "$$failed" ]; then echo "equiv: FAIL$$failed"; exit 1; fi
	@echo "equiv: PASS $(words $(EQUIV_UNITS)) units ($(EQUIV_NETLIST) netlists)"

# Chosen top-level tests and the reset from X on the synthesized netlist of
# make synth (outside CI)
GATE_TESTS ?= abc_loop fault_restart reset_traffic random_errors random_xlate_1 \
              zvkned_fips random_zvkned_1 misal_pieces misal_straddle prefetch_lines

gate-test:
	@$(GATE_TEST_CMD)
	@echo "gate-test: PASS $(words $(GATE_TESTS)) tests"

gate-reset:
	@$(GATE_RESET_CMD)

clean:
	rm -rf $(BUILD)
