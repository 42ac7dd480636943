#!/usr/bin/env bash
set -uo pipefail

build_dir=${BUILD:-build}
timeout_s=${TEST_TIMEOUT:-1800}
jobs=${JOBS:-$(nproc)}

# A run listed as "known BUILD TEST SEED ..." is a failing case kept in the suite and listed in
# doc/known_issues.rst. Its result is printed but does not fail the target.
run_one() {
  local known=0
  if [[ $1 == known ]]; then
    known=1
    shift
  fi
  local build=$1 test=$2 seed=$3
  shift 3
  local sim="$build_dir/tb/$build/Vtic_tb_top"
  local log="$build_dir/test/${build}_${test}_${seed}.log"
  local reason=""
  mkdir -p "$build_dir/test"

  if [[ ! $seed =~ ^[0-9]+$ ]]; then
    reason="seed is not a number"
  elif [[ ! -x $sim ]]; then
    reason="no simulator $sim"
  else
    # Verilator picks a random seed for zero, so its seed is offset by one.
    local out="$build_dir/test/${build}_${test}_${seed}"
    mkdir -p "$out"
    timeout "$timeout_s" "$sim" +verilator+rand+reset+2 "+verilator+seed+$((seed + 1))" \
      "+TEST=$test" "+SEED=$seed" "+OUTDIR=$out" "$@" >"$log" 2>&1
    local status=$?

    # The last line before Verilator's own report lines must be the pass line.
    local last
    last=$(grep -v '^- ' "$log" | grep -v '^\s*$' | tail -n 1)
    if ((status == 124)); then
      reason="timed out after ${timeout_s} s"
    elif ((status != 0)); then
      reason="exit status $status"
    elif grep -qE '^\s*(%Error|%Fatal|ERROR|FATAL)|Assertion failed' "$log"; then
      reason="error printed"
    elif [[ $last != "TEST PASSED" ]]; then
      reason="no TEST PASSED line"
    fi
  fi

  if ((known)); then
    if [[ -z $reason ]]; then
      echo "KNOWN-ISSUE-PASSES $build $test $seed $log"
    else
      echo "KNOWN-ISSUE-FAILS $build $test $seed ($reason) $log"
    fi
  elif [[ -z $reason ]]; then
    echo "PASS $build $test $seed"
  else
    echo "FAIL $build $test $seed ($reason) $log"
    return 1
  fi
}

if [[ ${1:-} == --one ]]; then
  shift
  (($# >= 3)) || { echo "usage: $0 --one BUILD TEST SEED [PLUSARGS...]" >&2; exit 2; }
  run_one "$@"
  exit
fi

list=${1:?usage: $0 LIST | --one BUILD TEST SEED [PLUSARGS...]}
[[ -f $list ]] || { echo "missing test list $list" >&2; exit 1; }
runs=$(grep -Ev '^\s*(#|$)' "$list")
if [[ -z $runs ]]; then
  echo "no test runs in $list"
  exit 1
fi

mkdir -p "$build_dir/test"
results="$build_dir/test/results.txt"
export build_dir timeout_s
export -f run_one
# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one <<<"$runs" | tee "$results"

total=$(grep -cv '^known' <<<"$runs")
known=$(grep -c '^known' <<<"$runs")
passed=$(grep -c '^PASS' "$results")
failed=$((total - passed))
echo "$passed passed, $failed failed, $known known-issue runs (not counted)"
((failed == 0))
