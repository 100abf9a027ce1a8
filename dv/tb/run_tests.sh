#!/usr/bin/env bash
# Top-level test runner
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/tb}
filelist=${RTL_FILELIST:-$root/rtl/kdy_vpu.f}
list=${TEST_LIST:-$root/dv/tb/tests.txt}
known=${KNOWN_LIST:-$root/dv/tb/known_failures.txt}
jobs=${JOBS:-2}
verilate=${VERILATOR:-verilator}

# Take a first argument with a slash as the build folder
if [[ $# -gt 0 && "$1" == */* ]]; then
  mkdir -p "$1"
  build=$(cd "$1" && pwd)
  shift
fi

# Leave out any model source that brings its own main
model_sources=()
for source in "$root"/dv/model/*.cpp; do
  grep -q -E '^int main' "$source" || model_sources+=("$source")
done

# Report user plus system seconds of timed commands
TIMEFORMAT='%U %S'
cpu_seconds() {
  tail -n 1 "$1" | awk '{ printf "%d", $1 + $2 + 0.5 }'
}

# Build the simulator
build_harness() {
  echo "building the testbench in $build"
  if ! { time $verilate --cc --exe --build -j "$jobs" -O2 --assert -Wno-fatal --trace \
      --x-assign unique --x-initial unique \
      -Irtl/include -f "$filelist" \
      "$root/dv/tb/kdy_tb_vrf_monitor.sv" "$root"/dv/sva/*.sv \
      "$root"/dv/tb/*.cpp "${model_sources[@]}" \
      -CFLAGS "-std=c++17 -I$root/dv/model -I$root/dv/tb" \
      --top-module kdy_vpu -Mdir "$build/obj" -o kdy_tb >"$build/logs/build.log" 2>&1; } \
      2>"$build/logs/build.cpu"; then
    tail -n 30 "$build/logs/build.log"
    echo "FAIL build (log in $build/logs/build.log)"
    exit 1
  fi
  echo "built in $(cpu_seconds "$build/logs/build.cpu") CPU s"
}

mkdir -p "$build/logs"
[[ -n "${COVERAGE_DIR:-}" ]] && mkdir -p "$COVERAGE_DIR"
cd "$root"

# Build once, or take the testbench that HARNESS_BUILT=1 says is built
if [[ "${HARNESS_BUILT:-}" == 1 ]]; then
  [[ -x "$build/obj/kdy_tb" ]] || { echo "FAIL build (no testbench in $build)"; exit 1; }
  echo "using the testbench in $build"
else
  build_harness
fi
[[ "${BUILD_ONLY:-}" == 1 ]] && exit 0

# Run every listed test, or only those named on the command line
passed=0
failed=0
expected=0
cpu_total=0
failures=()

# Read the known failures: name, then the reason
declare -A known_reason
if [[ -f "$known" ]]; then
  while read -r name reason; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    known_reason[$name]=$reason
  done <"$known"
fi

# Read a file of test names, one a line
read_names() {
  local file=$1 name rest
  [[ -f "$file" ]] || { echo "FAIL no file $file" >&2; return 1; }
  while read -r name rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    echo "$name"
  done <"$file"
}

# Take the tests that TEST_ONLY names, or all but those that TEST_SKIP names
declare -A only_names skip_names
if [[ -n "${TEST_ONLY:-}" ]]; then
  selected=$(read_names "$TEST_ONLY") || exit 1
  for name in $selected; do only_names[$name]=1; done
fi
if [[ -n "${TEST_SKIP:-}" ]]; then
  selected=$(read_names "$TEST_SKIP") || exit 1
  for name in $selected; do skip_names[$name]=1; done
fi

# Pick the tests, each with its options
names=()
total=0
declare -A test_options listed
while read -r name options; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  total=$((total + 1))
  listed[$name]=1
  if [[ $# -gt 0 && ! " $* " =~ " $name " ]]; then
    continue
  fi
  [[ -n "${TEST_ONLY:-}" && -z "${only_names[$name]:-}" ]] && continue
  [[ -n "${skip_names[$name]:-}" ]] && continue
  [[ " $options " =~ " --test " ]] || options="--test $name $options"
  names+=("$name")
  test_options[$name]=$options
done <"$list"

# Refuse a named test that the list does not hold
for name in "$@" "${!only_names[@]}" "${!skip_names[@]}"; do
  if [[ -z "${listed[$name]:-}" ]]; then
    echo "FAIL unknown test $name (not in $list)"
    exit 1
  fi
done
if [[ ${#names[@]} -eq 0 ]]; then
  echo "FAIL no test selected from $list"
  exit 1
fi
echo "running ${#names[@]} of the $total tests of $list, $jobs at a time"

# Run one test and leave its exit status, wall and CPU seconds beside its log
run_one() {
  local name=$1 start status
  local coverage=()
  start=$(date +%s)
  # Give a coverage build one counter file per test
  [[ -n "${COVERAGE_DIR:-}" ]] && coverage=("+verilator+coverage+file+$COVERAGE_DIR/$name.dat")
  { time { (cd "$build" && ./obj/kdy_tb ${test_options[$name]} "${coverage[@]}") \
      >"$build/logs/$name.log" 2>&1; }; } 2>"$build/logs/$name.cpu"
  status=$?
  echo "$status $(( $(date +%s) - start )) $(cpu_seconds "$build/logs/$name.cpu")" \
    >"$build/logs/$name.status"
}

# Judge one finished test and print its line
judge() {
  local name=$1 status=1 seconds=0 cpu=0 summary
  # A test with no status file never finished, so it counts as failed
  [[ -f "$build/logs/$name.status" ]] && read -r status seconds cpu <"$build/logs/$name.status"
  cpu_total=$((cpu_total + cpu))
  summary=$(grep -m1 -E '^\[tb\] (PASS|FAIL)' "$build/logs/$name.log" || true)
  if [[ $status -eq 0 && "$summary" == *PASS* ]]; then
    passed=$((passed + 1))
    printf 'PASS  %-20s %4ss %5s CPU s\n' "$name" "$seconds" "$cpu"
    [[ -n "${known_reason[$name]:-}" ]] && echo "      $name passes but is listed as a known failure"
  elif [[ -n "${known_reason[$name]:-}" ]]; then
    expected=$((expected + 1))
    printf 'KNOWN %-20s %4ss  %s\n' "$name" "$seconds" "${known_reason[$name]}"
  else
    failed=$((failed + 1))
    failures+=("$name")
    printf 'FAIL  %-20s %4ss  %s\n' "$name" "$seconds" \
      "$(grep -m1 -E 'ERROR|Error|Assertion' "$build/logs/$name.log" | cut -c1-150)"
  fi
}

# A mutant run stops at its first failure
# It starts no test after a failure and reports each test as it ends, but
# lets the tests that are still running finish, because each ends by its own
# cycle watchdog.
if [[ "${STOP_ON_FAIL:-0}" == 1 ]]; then
  declare -A running=()
  next=0
  while true; do
    # Start tests up to the job count
    while [[ $failed -eq 0 && $next -lt ${#names[@]} && ${#running[@]} -lt $jobs ]]; do
      name=${names[$next]}
      rm -f "$build/logs/$name.status"
      run_one "$name" &
      running[$!]=$name
      next=$((next + 1))
    done
    [[ ${#running[@]} -eq 0 ]] && break

    # Judge the next test that ends
    finished=""
    wait -n -p finished "${!running[@]}"
    name=${running[$finished]}
    unset "running[$finished]"
    judge "$name"
  done
else
  # Run up to the job count at once, then report in list order
  for name in "${names[@]}"; do
    rm -f "$build/logs/$name.status"
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
      wait -n
    done
    run_one "$name" &
  done
  wait
  for name in "${names[@]}"; do
    judge "$name"
  done
fi

echo "$passed passed, $failed failed, $expected known failures, $cpu_total CPU s of tests"

# Check that a run without a failure judged every test
if [[ $failed -eq 0 && $((passed + expected)) -ne ${#names[@]} ]]; then
  echo "FAIL runner: $((passed + expected)) of ${#names[@]} tests judged"
  exit 1
fi
[[ $failed -eq 0 ]] || { echo "failed: ${failures[*]}"; exit 1; }
