#!/usr/bin/env bash
set -uo pipefail

# Builds every unit testbench of dv/tb/unit and runs it, by default on the small build and seed 1
# (UNIT_SIZES="small large" and UNIT_SEEDS="1 2 3" widen the run, UNIT_TBS picks testbenches). A run
# passes with exit status 0, no error line and a line that ends in PASS, PASSED or "cycles checked".
# Width warnings are off because the testbenches mix int and longint arithmetic on purpose.
build_dir=${BUILD:-build}/unit
jobs=${JOBS:-$(nproc)}
seeds=${UNIT_SEEDS:-1}
sizes=${UNIT_SIZES:-small}
mkdir -p "$build_dir"

run_unit() {
  local tb=$1 size=$2 seeds=$3 defines="" status=0
  [[ $size == small ]] && defines="+define+TIC_SMALL"
  local obj="$build_dir/${tb}_$size" start=$SECONDS
  if ! verilator --binary --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
    -j 2 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1" $defines --top-module "$tb" \
    --Mdir "$obj" rtl/lint_waivers.vlt dv/tb/unit/*.vlt -f rtl/tic_rtl.f +incdir+dv/tb/unit \
    dv/tb/unit/tic_cal_model_pkg.sv "dv/tb/unit/$tb.sv" > "$obj.build.log" 2>&1; then
    echo "FAIL $tb $size (build, see $obj.build.log)"
    return 1
  fi
  local built=$((SECONDS - start))
  # Named cases of a testbench, each run on every seed
  local cases=default case
  [[ $tb == tic_msd_tb ]] && cases="random dual busy block_full window window_full clip_full s4 s4_tone"
  for seed in $seeds; do
    for case in $cases; do
      local log="$obj.$seed.log" name="$tb $size seed $seed" args=()
      if [[ $case != default ]]; then
        log="$obj.$case.$seed.log"
        name="$tb $size $case seed $seed"
        args=("+test=$case")
      fi
      start=$SECONDS
      timeout 1200 "$obj/V$tb" "+seed=$seed" "+SEED=$seed" "+verilator+seed+$((seed + 1))" "${args[@]}" > "$log" 2>&1
      local rc=$?
      if ((rc != 0)) || grep -qE '^\s*(%Error|%Fatal|ERROR|FATAL)|Assertion failed' "$log" ||
        ! grep -qE '(PASS|PASSED|cycles checked)\s*$|PASS [0-9]+ cycles checked' "$log"; then
        echo "FAIL $name (see $log, build $built s, run $((SECONDS - start)) s)"
        status=1
      else
        echo "PASS $name (build $built s, run $((SECONDS - start)) s)"
      fi
    done
  done
  return $status
}

export build_dir
export -f run_unit
tbs=${UNIT_TBS:-$(cd dv/tb/unit && ls tic_*_tb.sv | sed 's/\.sv$//')}
[[ -n $tbs ]] || { echo "no unit testbenches"; exit 1; }
results="$build_dir/results.txt"

# Each build compiles with two jobs, so half as many testbenches as jobs go at once.
for tb in $tbs; do
  for size in $sizes; do
    echo "$tb $size"
  done
done | xargs -P "$(((jobs + 1) / 2))" -L 1 bash -c 'run_unit "$1" "$2" "'"$seeds"'"' run_unit | tee "$results"
failed=$(grep -c '^FAIL' "$results")
echo "$(grep -c '^PASS' "$results") unit runs passed, $failed failed"
((failed == 0))
