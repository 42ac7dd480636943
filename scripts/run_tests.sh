#!/usr/bin/env bash
set -uo pipefail

build_dir=${BUILD:-build}
timeout_s=${TEST_TIMEOUT:-1800}
jobs=${JOBS:-$(nproc)}

# A run is named by its whole line less the known mark, so that two lines that differ only in their
# plusargs keep their logs and output folders apart.
run_name() {
  local name="" word
  for word in "$@"; do
    word=${word#+}
    name+=${name:+_}${word//[^A-Za-z0-9._=-]/-}
  done
  echo "${name//=/-}"
}

# A run listed as "known BUILD TEST SEED ..." is a failing case kept in the suite and listed in
# doc/known_issues.rst. Its result is printed but does not fail the target.
run_one() {
  local known=0
  if [[ $1 == known ]]; then
    known=1
    shift
  fi
  local build=$1 test=$2 seed=$3
  local run="$*" name
  name=$(run_name "$@")
  shift 3
  local sim="$build_dir/tb/$build/Vtic_tb_top"
  local log="$build_dir/test/$name.log"
  local out="$build_dir/test/$name"
  local reason="" start=$SECONDS
  mkdir -p "$build_dir/test"

  if [[ ! $seed =~ ^[0-9]+$ ]]; then
    reason="seed is not a number"
  elif [[ ! -x $sim ]]; then
    reason="no simulator $sim"
  else
    # Verilator picks a random seed for zero, so its seed is offset by one. A coverage build writes
    # its data into the run's own folder.
    rm -rf "$out"
    mkdir -p "$out"
    timeout "$timeout_s" "$sim" +verilator+rand+reset+2 "+verilator+seed+$((seed + 1))" \
      "+verilator+coverage+file+$out/coverage.dat" \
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

  local took="in $((SECONDS - start)) s"
  if ((known)); then
    if [[ -z $reason ]]; then
      echo "KNOWN-ISSUE-PASSES $run $took $log"
    else
      echo "KNOWN-ISSUE-FAILS $run ($reason) $took $log"
    fi
  elif [[ -z $reason ]]; then
    echo "PASS $run $took"
  else
    echo "FAIL $run ($reason) $took $log"
    return 1
  fi
}

case ${1:-} in
  --one)
    shift
    (($# >= 3)) || { echo "usage: $0 --one BUILD TEST SEED [PLUSARGS...]" >&2; exit 2; }
    run_one "$@"
    exit
    ;;
  --name)
    shift
    [[ ${1:-} == known ]] && shift
    (($# >= 3)) || { echo "usage: $0 --name BUILD TEST SEED [PLUSARGS...]" >&2; exit 2; }
    run_name "$@"
    exit
    ;;
esac

usage="usage: $0 LIST... | --one BUILD TEST SEED [PLUSARGS...] | --name BUILD TEST SEED [PLUSARGS...]"
(($#)) || { echo "$usage" >&2; exit 2; }
lists=("$@")
runs=""
for list in "${lists[@]}"; do
  [[ -f $list ]] || { echo "missing test list $list" >&2; exit 1; }
  runs+=$(grep -Ev '^\s*(#|$)' "$list")$'\n'
done
runs=$(grep -v '^\s*$' <<<"$runs")
if [[ -z $runs ]]; then
  echo "no test runs in ${lists[*]}"
  exit 1
fi

# NAMES
# Runs go side by side, so a list in which two lines would write the same log is refused whole.
declare -A line_of=()
clash=0
while read -r line; do
  # shellcheck disable=SC2086
  set -- $line
  [[ $1 == known ]] && shift
  if (($# < 3)); then
    echo "fewer than three words: $line" >&2
    clash=1
    continue
  fi
  name=$(run_name "$@")
  if [[ -n ${line_of[$name]:-} ]]; then
    echo "two lines share the run name $name:" >&2
    echo "  ${line_of[$name]}" >&2
    echo "  $line" >&2
    clash=1
  fi
  line_of[$name]=$line
done <<<"$runs"
((clash == 0)) || { echo "refusing ${lists[*]}, nothing was run" >&2; exit 2; }

mkdir -p "$build_dir/test"
results="$build_dir/test/results_$(basename "${RESULTS:-${lists[0]}}" .list).txt"
export build_dir timeout_s
export -f run_one run_name
# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one <<<"$runs" | tee "$results"

total=$(grep -cv '^known' <<<"$runs")
known=$(grep -c '^known' <<<"$runs")
passed=$(grep -c '^PASS' "$results")
failed=$((total - passed))
echo "results: $results"
echo "$passed passed, $failed failed, $known known-issue runs (not counted)"
((failed == 0))
