# Tool commands for synthesis, simulation, layout and equivalence
# The Makefile includes this file; it is the only place that names these tools.

GATESYN ?= gatesyn
POPPY   ?= poppy

# Commands of this flow that must be on PATH
FLOW_TOOLS = $(GATESYN) $(POPPY)

# Elaboration with the chip rules: no latch, loop, undriven or multiply driven net
ELAB_CMD = set -o pipefail; \
  $(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(FILELIST) \
    2>&1 | tee $(BUILD)/elab/gatesyn_lint.log

# Top-level harness built and run on the simulator, with the tests that
# TEST_ONLY or TEST_SKIP picks
SIM_TOP_TESTS = VERILATOR="$(POPPY) verilate" dv/tb/run_tests.sh $(BUILD)/tb-sim

# Unit testbench on the simulator: $(call SIM_UNIT_TEST,name,seed)
SIM_UNIT_TEST = $(POPPY) sim -f dv/unit/$(1)/tb.f --top tb_$(1) --seed $(2)

# Mutant runs on the simulator; {name} is the unit testbench
MUTANT_UNIT_BUILD = $(POPPY) elab -f dv/unit/{name}/tb.f --top tb_{name}
MUTANT_UNIT_TEST = $(POPPY) sim -f dv/unit/{name}/tb.f --top tb_{name} --seed 1
MUTANT_TOP_TEST  = VERILATOR="$(POPPY) verilate" JOBS=$(MUTANT_TEST_JOBS) STOP_ON_FAIL=1 \
  dv/tb/run_tests.sh build/tb

# Whole-design synthesis at the slow corner; fails on a missing summary section
SYNTH_DIR = $(BUILD)/synth
SYNTH_CMD = set -o pipefail; rm -f $(SYNTH_DIR)/summary.rpt && \
  $(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
    $(TOP) $(FILELIST) syn/$(TOP).sdc $(SYNTH_DIR) 2>&1 | tee $(SYNTH_DIR)/synth.log && \
  for section in 'Area' 'Macros' 'Timing' 'Worst paths' 'Worst path by unit' 'Named stages'; do \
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

# Unit layout: synthesis of one unit, then the layout flow with the router
LAYPNR    ?= laypnr
PNR_CORES ?= 1
PNR_TOOLS  = $(GATESYN) $(LAYPNR)

# A view of a laid-out sub-block beside the unit's folder:
# $(call PNR_BLOCK_VIEW,unit folder,block,file suffix)
PNR_BLOCK_VIEW = $(abspath $(1)/../$(2))/results/asap7/$(2)/base/$(2)$(3)

# Synthesize a unit for layout, with the stages for the equivalence check
# and its laid-out sub-blocks as black boxes; an SDC line that synthesis
# could not run fails the step:
# $(call PNR_SYNTH_CMD,unit,folder,macro count,sub-blocks)
PNR_SYNTH_CMD = set -o pipefail; rm -rf $(2)/synth && mkdir -p $(2)/synth && \
  PNR_UNIT=$(1) SYNTH_STAGES=$(abspath $(2))/synth/stages \
  SYNTH_BLOCKS="$(4)" \
  SYNTH_BLOCK_LIBS="$(foreach block,$(4),$(call PNR_BLOCK_VIEW,$(2),$(block),_WC.lib))" \
  SYNTH_BLOCK_LEFS="$(foreach block,$(4),$(call PNR_BLOCK_VIEW,$(2),$(block),.lef))" \
  $(GATESYN) --run-record $(2)/synth/run.json tools/synth.tcl \
    $(1) $(FILELIST) syn/pnr/kdy_unit.sdc $(2)/synth - $(3) > $(2)/synth/synth.log 2>&1 \
    || { tail -20 $(2)/synth/synth.log; exit 1; }; \
  grep -q '^safe| kdy_unit.sdc: $(1),' $(2)/synth/synth.log \
    || { echo "pnr: $(1): synthesis did not read the whole SDC"; exit 1; }; \
  ! grep -E '\[SDC-[0-9]+\]' $(2)/synth/synth.log \
    || { echo "pnr: $(1): synthesis refused an SDC line"; exit 1; }

# Synthesize a unit alone with the block's port budgets, for the split
# points of the nets between units:
# $(call PNR_BUDGET_SYNTH_CMD,unit,folder,macro count)
PNR_BUDGET_SYNTH_CMD = set -o pipefail; \
  $(GATESYN) --run-record $(2)/run.json tools/synth.tcl \
    $(1) $(FILELIST) syn/$(TOP).sdc $(2) - $(3) > $(2)/synth.log 2>&1 \
    || { tail -20 $(2)/synth.log; exit 1; }

# Run the layout flow on the router from the synthesized netlist; the flow's
# own synthesis is skipped by marking its outputs as given, and a sub-block
# also gets its abstract views:
# $(call PNR_FLOW_CMD,unit,folder,sub-blocks,abstract wanted)
PNR_FLOW_CMD = set -o pipefail; \
  work=$(abspath $(2)); results=$$work/results/asap7/$(1)/base; \
  rm -rf $$work/results $$work/logs $$work/reports $$work/objects $$work/runtime.txt && \
  mkdir -p $$results && \
  cp $$work/synth/$(1).v $$results/1_2_yosys.v && \
  cp syn/pnr/kdy_unit.sdc $$results/1_2_yosys.sdc && \
  start=$$(date +%s) && \
  PNR_UNIT=$(1) $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$$work \
    PNR_UNIT=$(1) PNR_NETLIST=$$work/synth/$(1).v \
    PNR_BLOCKS="$(3)" PNR_BLOCK_ROOT=$(abspath $(2)/..) PNR_SUB_BLOCK=$(if $(4),1,0) \
    OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
    finish $(if $(4),generate_abstract) > $$work/flow.log 2>&1 \
    || { tail -30 $$work/flow.log; exit 1; }; \
  echo "seconds $$(( $$(date +%s) - start ))" > $$work/runtime.txt

# Equivalence of one unit netlist with its RTL, macros and laid-out
# sub-blocks at their pins, run by eqcheck:
# $(call EQUIV_UNIT_CMD,unit,netlist,stage folder,work folder,sub-blocks)
EQCHECK       ?= eqcheck
EQUIV_BUDGET  ?= 1800
EQUIV_THREADS ?= 2
EQUIV_UNIT_CMD = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) \
  EQCHECK_BUDGET=$(EQUIV_BUDGET) EQCHECK_THREADS=$(EQUIV_THREADS) \
  EQCHECK_BLACKBOX="$(5)" \
  tools/eqcheck_unit.sh $(1) $(2) $(3) $(FILELIST) $(4)

# Top-level harness on the synthesized netlist, with the kit's cell models
GATE_TEST_CMD = VERILATOR="$(POPPY) verilate" JOBS=$(JOBS) \
  dv/gate/run_gate_test.sh $(BUILD)/gate/test $(SYNTH_DIR)/$(TOP).v $(GATE_TESTS)

# Reset of the synthesized netlist from X, in four states and without timing
GATE_RESET_CMD = GATE_SIM="$(POPPY) sim -nospecify" \
  dv/gate/run_gate_reset.sh $(BUILD)/gate/reset $(SYNTH_DIR)/$(TOP).v
