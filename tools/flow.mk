# Tool commands for synthesis, simulation and equivalence
# The Makefile includes this file; it is the only place that names these tools.

GATESYN ?= gatesyn
POPPY   ?= poppy

# Commands of this flow that must be on PATH
FLOW_TOOLS = $(GATESYN) $(POPPY)

# Elaboration with the chip rules: no latch, loop, undriven or multiply driven net
ELAB_CMD = set -o pipefail; \
  $(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(FILELIST) \
    2>&1 | tee $(BUILD)/elab/gatesyn_lint.log

# Top-level harness built and run on the simulator
SIM_TOP_TESTS = VERILATOR="$(POPPY) verilate" dv/tb/run_tests.sh $(BUILD)/tb-sim

# Unit testbench on the simulator: $(call SIM_UNIT_TEST,name,seed)
SIM_UNIT_TEST = $(POPPY) sim -f dv/unit/$(1)/tb.f --top tb_$(1) --seed $(2)

# Mutant runs on the simulator; {name} is the unit testbench
MUTANT_UNIT_BUILD = $(POPPY) elab -f dv/unit/{name}/tb.f --top tb_{name}
MUTANT_UNIT_TEST = $(POPPY) sim -f dv/unit/{name}/tb.f --top tb_{name} --seed 1
MUTANT_TOP_TEST  = VERILATOR="$(POPPY) verilate" JOBS=1 STOP_ON_FAIL=1 dv/tb/run_tests.sh build/tb

# Whole-design synthesis at the slow corner; fails on a missing summary section
SYNTH_DIR = $(BUILD)/synth
SYNTH_CMD = set -o pipefail; rm -f $(SYNTH_DIR)/summary.rpt && \
  $(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
    $(TOP) $(FILELIST) syn/$(TOP).sdc $(SYNTH_DIR) 2>&1 | tee $(SYNTH_DIR)/synth.log && \
  for section in 'Area' 'Macros' 'Timing' 'Worst paths' 'Worst path by unit'; do \
    grep -qx "== $$section" $(SYNTH_DIR)/summary.rpt \
      || { echo "synth: missing section: $$section"; exit 1; }; \
  done

# One unit alone, without the RAM macros; UNIT_DIR holds its file list
SYNTH_UNIT_CMD = set -o pipefail; rm -f $(UNIT_DIR)/summary.rpt && \
  SYNTH_MACRO_COUNT=0 $(GATESYN) --run-record $(UNIT_DIR)/run.json tools/synth.tcl \
    $(UNIT) $(UNIT_DIR)/files.f syn/kdy_unit.sdc $(UNIT_DIR) 2>&1 | tee $(UNIT_DIR)/synth.log && \
  for section in 'Area' 'Timing' 'Worst paths'; do \
    grep -qx "== $$section" $(UNIT_DIR)/summary.rpt \
      || { echo "synth: missing section: $$section"; exit 1; }; \
  done
