#!/usr/bin/env bash
# Netlist reset from unknown state, and a run that must catch a planted X
#
# usage: dv/gate/run_gate_reset.sh BUILD_DIR NETLIST
set -u

if [[ $# -ne 2 ]]; then
  echo "usage: $0 BUILD_DIR NETLIST" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
netlist=$(realpath "$2")
simulate=${GATE_SIM:?GATE_SIM names the four-state simulator command}
cells=${CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}
planted=${PLANTED_OUTPUT:-rsp_valid_o}

# Check the inputs
if [[ ! -f "$netlist" ]]; then
  echo "gate-reset: FAIL missing netlist $netlist"
  exit 1
fi
models=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(ls "$cells"/asap7sc7p5t_"${group}"_RVT_*.v 2>/dev/null | head -n 1)
  if [[ -z "$model" ]]; then
    echo "gate-reset: FAIL no $group cell model in $cells"
    exit 1
  fi
  models+=("$model")
done

# Run the testbench on one netlist; leave the log and the exit status
run_reset() {
  local design=$1 log=$2
  (cd "$root" && $simulate "${models[@]}" "$root/rtl/ram/fakeregfile_64x64.v" "$design" \
    "$root/dv/gate/tb_gate_reset.sv" --top tb_gate_reset) >"$log" 2>&1
}

# Check the netlist itself
echo "gate-reset: simulating $netlist from unknown state"
start=$(date +%s)
run_reset "$netlist" "$build/reset.log"
status=$?
grep -E '^\[gate-reset\]' "$build/reset.log"
netlist_passed=0
if [[ $status -eq 0 ]] && grep -q '^\[gate-reset\] PASS' "$build/reset.log"; then
  netlist_passed=1
  echo "gate-reset: the netlist passed in $(($(date +%s) - start)) s"
else
  grep -v '^\[gate-reset\]' "$build/reset.log" | tail -n 10
  echo "gate-reset: the netlist failed, exit $status (log in $build/reset.log)"
fi

# Plant an X on one output of a scratch copy, at the pin that drives it
scratch=$build/planted_x.v
driver=$(grep -n -m1 -E "^\s*\.[A-Z]+\($planted\)" "$netlist" | cut -d: -f1)
if [[ -z "$driver" ]]; then
  echo "gate-reset: FAIL no cell pin drives $planted in the netlist"
  exit 1
fi
sed -e "${driver}s/($planted)/(${planted}_planted)/" "$netlist" \
  | awk -v net="$planted" '
      /^endmodule/ && !done { print "  wire " net "_planted;"; print "  assign " net " = 1'"'"'bx;"; done = 1 }
      { print }' >"$scratch"
echo "gate-reset: simulating a copy with $planted driven to X, which must fail"
run_reset "$scratch" "$build/planted.log"
status=$?
planted_caught=0
if [[ $status -ne 0 ]] && grep -q "ERROR .*$planted is x" "$build/planted.log"; then
  planted_caught=1
  echo "gate-reset: the planted X was reported: $(grep -m1 "ERROR .*$planted is x" "$build/planted.log")"
else
  tail -n 20 "$build/planted.log"
  echo "gate-reset: the check missed the planted X on $planted (log in $build/planted.log)"
fi

if [[ $netlist_passed -eq 1 && $planted_caught -eq 1 ]]; then
  echo "gate-reset: PASS"
else
  echo "gate-reset: FAIL"
  exit 1
fi
