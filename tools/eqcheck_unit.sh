#!/usr/bin/env bash
# Unit netlist equivalence
set -u

if [[ $# -ne 5 ]]; then
  echo "usage: $0 UNIT NETLIST STAGES FILELIST WORKDIR" >&2
  exit 2
fi
unit=$1
netlist=$2
stages=$3
filelist=$4
work=$5
budget=${EQCHECK_BUDGET:-1800}
threads=${EQCHECK_THREADS:-2}
defines=${EQCHECK_DEFINES:-KDY_ASAP7}
blackboxes=${EQCHECK_BLACKBOX:-}
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

fail() {
  echo "eqcheck: $unit FAIL: $*"
  exit 1
}

# Check the inputs
[[ -f "$netlist" ]] || fail "missing netlist $netlist"
[[ -d "$stages" ]] || fail "missing stage folder $stages"
[[ -f "$filelist" ]] || fail "missing file list $filelist"

# Slow-corner RVT cells, then the register-file macro
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir/fakeregfile_64x64.lib")
for lib in "${libs[@]}"; do
  [[ -f "$lib" ]] || fail "missing library $lib"
done

# Copy the inputs one folder below the working folder, because eqcheck
# refuses inputs in the folder it runs in and paths through links
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/$unit.v" || fail "cannot copy $netlist"
cp -rL "$stages" "$work/in/stages" || fail "cannot copy $stages"
echo "eqcheck: $unit netlist $netlist, stages $stages"

# Write the reference from the RTL
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done
define_options=()
for define in $defines; do
  define_options+=(-D "$define")
done

# Keep laid-out sub-blocks as boxes, compared at their pins
box_options=()
for module in $blackboxes; do
  box_options+=(--blackbox "$module")
done
[[ -n "$blackboxes" ]] && echo "eqcheck: $unit keeps $blackboxes as boxes"
if ! $gatesyn ref --top "$unit" "${lib_options[@]}" "${define_options[@]}" "${box_options[@]}" -f "$filelist" \
    -o "$work/in/ref.v" --findings "$work/in/ref.findings" >"$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  fail "the reference was not written (log in $work/ref.log)"
fi

# Show the findings that leave values open; under golden_x: free the netlist
# must agree whatever such a value holds, so none of them is let off
grep -E '^(x|z|undriven|full_case|parallel_case|latch|init)\b' "$work/in/ref.findings" \
  | sed -e "s/^/eqcheck: $unit reference finding: /"

# Name the physical-only cells of a routed netlist, which have no function
physical=$(grep -oE '^\s*(TAPCELL|FILLER|FILLERxp5|DECAPx[0-9]+)_ASAP7_75t_R\b' "$work/in/$unit.v" \
  | tr -d ' ' | sort -u | paste -sd, -)
[[ -n "$physical" ]] && echo "eqcheck: $unit ignores the physical cells $physical"

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/$unit.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]:0:${#libs[@]}-1}"
  printf "'%s']\n" "${libs[-1]}"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  [[ -n "$physical" ]] && echo "ignored_cells: [${physical}]"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# Prove, with a hard stop past the wall budget
echo "eqcheck: $unit proving (budget ${budget} s)"
start=$(date +%s)
(cd "$work" && timeout --kill-after=60 $((budget + 120)) $eqcheck --config job.yaml) >"$work/run.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
verdict=$(grep -m1 -o 'Verdict: .*' "$work/run.log")
if [[ -n "$verdict" ]]; then
  echo "eqcheck: $unit ${verdict:0:160}"
else
  tail -n 5 "$work/run.log"
fi
case $status in
  0) echo "eqcheck: $unit PASS (${seconds} s)" ;;
  1) fail "not equivalent (${seconds} s, log in $work/run.log)" ;;
  2) fail "no answer within the budget (${seconds} s)" ;;
  3) fail "the netlist was refused (${seconds} s)" ;;
  4) fail "the job, a library or the reference was refused (${seconds} s)" ;;
  124 | 137) fail "timed out (${seconds} s)" ;;
  *) fail "the checker could not run, exit $status (${seconds} s)" ;;
esac
