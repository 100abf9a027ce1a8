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

# One unit at the slow corner against its own area budget and no macros:
# $(call SYNTH_UNIT_CMD,top,file list,constraints,output folder,area in um2)
SYNTH_UNIT_CMD = set -o pipefail; rm -f $(4)/summary.rpt && \
  $(GATESYN) --run-record $(4)/run.json tools/synth.tcl \
    $(1) $(2) $(3) $(4) $(5) 0 2>&1 | tee $(4)/synth.log && \
  for section in 'Area' 'Macros' 'Timing' 'Worst paths' 'Worst path by unit'; do \
    grep -qx "== $$section" $(4)/summary.rpt \
      || { echo "synth: missing section: $$section"; exit 1; }; \
  done

# Equivalence of one unit netlist with its RTL, macros at their pins:
# $(call EQCHECK_UNIT_CMD,unit,netlist,stage folder,work folder)
EQCHECK         ?= eqcheck
EQCHECK_BUDGET  ?= 1800
EQCHECK_THREADS ?= 2
EQCHECK_UNIT_CMD = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) \
  EQCHECK_BUDGET=$(EQCHECK_BUDGET) EQCHECK_THREADS=$(EQCHECK_THREADS) \
  tools/eqcheck_unit.sh $(1) $(2) $(3) $(FILELIST) $(4)

# Top-level harness on the synthesized netlist, with the kit's cell models
GATE_TEST_CMD = VERILATOR="$(POPPY) verilate" JOBS=$(JOBS) \
  dv/gate/run_gate_test.sh $(BUILD)/gate/test $(SYNTH_DIR)/$(TOP).v $(GATE_TESTS)

# Reset of the synthesized netlist from X, in four states and without timing
GATE_RESET_CMD = GATE_SIM="$(POPPY) sim -nospecify" \
  dv/gate/run_gate_reset.sh $(BUILD)/gate/reset $(SYNTH_DIR)/$(TOP).v
