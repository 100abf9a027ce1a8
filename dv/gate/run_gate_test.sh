#!/usr/bin/env bash
# Top-level tests on the synthesized netlist
#
# usage: dv/gate/run_gate_test.sh BUILD_DIR NETLIST TEST...
set -u

if [[ $# -lt 3 ]]; then
  echo "usage: $0 BUILD_DIR NETLIST TEST..." >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
netlist=$(realpath "$2")
shift 2
list=$root/dv/tb/tests.txt
jobs=${JOBS:-2}
verilate=${VERILATOR:-verilator}
cells=${CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}

# Check the inputs
if [[ ! -f "$netlist" ]]; then
  echo "gate-test: FAIL missing netlist $netlist"
  exit 1
fi
models=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(ls "$cells"/asap7sc7p5t_"${group}"_RVT_*.v 2>/dev/null | head -n 1)
  if [[ -z "$model" ]]; then
    echo "gate-test: FAIL no $group cell model in $cells"
    exit 1
  fi
  models+=("$model")
done

# Leave out any model source that brings its own main
model_sources=()
for source in "$root"/dv/model/*.cpp; do
  grep -q -E '^int main' "$source" || model_sources+=("$source")
done

# Build the harness around the netlist, with no checker bound inside it
mkdir -p "$build/logs"
echo "gate-test: building the harness on $netlist in $build"
start=$(date +%s)
cd "$root"
if ! $verilate --cc --exe --build -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    "$netlist" "${models[@]}" "$root/rtl/ram/fakeregfile_64x64.v" \
    "$root"/dv/tb/*.cpp "${model_sources[@]}" \
    -CFLAGS "-std=c++17 -O1 -DKDY_TB_GATE -I$root/dv/model -I$root/dv/tb" \
    --top-module kdy_vpu -Mdir "$build/obj" -o kdy_tb_gate >"$build/logs/build.log" 2>&1; then
  tail -n 30 "$build/logs/build.log"
  echo "gate-test: FAIL build (log in $build/logs/build.log)"
  exit 1
fi
echo "gate-test: built in $(($(date +%s) - start)) s"

# Run each named test with the options of the top-level list
failed=0
for name in "$@"; do
  options=$(awk -v name="$name" '$1 == name { $1 = ""; print; found = 1 } END { exit !found }' "$list") || {
    echo "gate-test: FAIL $name is not in the top-level list"
    failed=$((failed + 1))
    continue
  }
  [[ " $options " =~ " --test " ]] || options="--test $name $options"
  echo "gate-test: running $name ($options)"
  start=$(date +%s)
  (cd "$build" && ./obj/kdy_tb_gate $options) >"$build/logs/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  grep -E '^\[tb\] [0-9]+ responses' "$build/logs/$name.log"
  summary=$(grep -m1 -E '^\[tb\] (PASS|FAIL)' "$build/logs/$name.log" || true)
  if [[ $status -eq 0 && "$summary" == *PASS* ]]; then
    echo "gate-test: PASS $name (${seconds} s)"
  else
    grep -m5 -E 'ERROR|error|Assertion' "$build/logs/$name.log"
    echo "gate-test: FAIL $name, exit $status (${seconds} s, log in $build/logs/$name.log)"
    failed=$((failed + 1))
  fi
done
if [[ $failed -ne 0 ]]; then
  echo "gate-test: FAIL $failed of $# tests"
  exit 1
fi
