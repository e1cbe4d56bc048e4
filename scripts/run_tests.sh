#!/usr/bin/env bash
# Run every unit and top-level test suite on fixed seeds, the suites side by side
set -u
build=${1:-build}
seed=${2:-1}
mkdir -p "$build/results"
build=$(cd "$build" && pwd)
status=0

# Build every testbench with line and cover point coverage unless told
# otherwise, so that make coverage merges the data of this run. The stamp
# tells this run's data files from older ones.
export CRN_COVERAGE=${CRN_COVERAGE:-1}
export CRN_TOP_BUILD=${CRN_TOP_BUILD:-$build/top}
if [ "$CRN_COVERAGE" = 1 ]; then
  touch "$build/results/coverage_start"
else
  rm -f "$build/results/coverage_start"
fi

# Run a command with its wall and CPU time written to a file
run_timed() {
  local file=$1
  shift
  local TIMEFORMAT="%R %U %S"
  { time "$@" 2>&1; } 2>"$file"
}

# CPU seconds of a time file
cpu_of() {
  awk '{ printf "%.0f", $2 + $3 }' "$1" 2>/dev/null
}

# Run one suite into its log, then print its verdict lines as one block.
# With --progress first, the suite's own progress lines are shown as they come.
run_suite() {
  local progress=0
  if [ "$1" = --progress ]; then
    progress=1
    shift
  fi
  local name=$1
  shift
  local log=$build/results/test_$name.log
  local start=$SECONDS
  if [ ! -e "$1" ] && ! command -v "$1" >/dev/null 2>&1; then
    echo "FAIL $name: $1 not found"
    echo "0 passed, 1 failed" >"$build/results/test_$name.txt"
    return 1
  fi
  local rc
  local timing=$build/results/test_$name.time
  if [ $progress -eq 1 ]; then
    run_timed "$timing" "$@" | tee "$log" | grep --line-buffered -E '^run.sh:'
    rc=${PIPESTATUS[0]}
  else
    run_timed "$timing" "$@" >"$log"
    rc=$?
  fi
  local line block
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  block=$(grep -E '^(PASS|FAIL|KNOWN)' "$log" | sed "s/^/  /")
  if [ -z "$line" ]; then
    block+=$'\n'"FAIL $name: no result line (exit $rc), see $log"$'\n'"$(tail -20 "$log")"
    line="0 passed, 1 failed"
  elif [ $rc -ne 0 ] && [[ $line == *" 0 failed" ]]; then
    block+=$'\n'"FAIL $name: exit $rc with no failed test, see $log"
    line="${line%% passed*} passed, 1 failed"
  fi
  echo "$line" >"$build/results/test_$name.txt"
  printf 'test: %s done in %d s, CPU %s s\n%s\n%s: %s\n' "$name" $((SECONDS - start)) "$(cpu_of "$timing")" \
    "$block" "$name" "$line"
  [[ $line == *" 0 failed" ]]
}

# Suites that need the reference vectors run after them
run_core_chain() {
  run_suite vectors python3 dv/model/gen_core_vectors.py --out "$build/vectors" --check
  run_suite core dv/core/run.sh "$build/core" "$build/vectors" "$seed"
}

# Run one unit suite by name
run_unit() {
  case "$1" in
    core) run_core_chain ;;
    model) run_suite model python3 dv/model/selftest.py ;;
    ram) run_suite ram dv/common_tb/run.sh "$build/common_tb" "$seed" ;;
    secded_code) run_suite secded_code dv/code/run.sh "$build/code" "$seed" ;;
    regs_header) run_suite regs_header python3 scripts/gen_regs.py --check ;;
    ctrl) run_suite ctrl dv/ctrl/run.sh "$build/ctrl" "$seed" ;;
    stats) run_suite stats dv/stats/run.sh "$build/stats" "$seed" ;;
    crc) run_suite crc dv/crc/run.sh "$build/crc" "$seed" ;;
    dma) run_suite dma dv/dma/run.sh "$build/dma" "$seed" ;;
    unload) run_suite unload dv/dma/run_unload.sh "$build/unload" "$seed" ;;
    rx) run_suite rx dv/rx/run.sh "$build/rx" "$seed" ;;
    recovery) run_suite recovery dv/rx/run_recovery.sh "$build/recovery" "$seed" ;;
    arq) run_suite arq dv/rx/run_arq.sh "$build/arq" "$seed" ;;
    enc) run_suite enc dv/enc/run.sh "$build/enc" "$seed" ;;
  esac
}

# Run a unit suite at a slightly lower priority, with its own share of build
# jobs. The top-level suite is the longest chain, and the unit suites fill
# the cores it leaves idle.
low_unit() {
  renice -n 3 -p "$BASHPID" >/dev/null 2>&1
  export CRN_JOBS=$unit_jobs
  run_unit "$1"
}

# Give the unit builds one compiler cache. Every unit testbench compiles the
# same Verilator runtime with the same options, so only the first build
# compiles it. Depend mode takes the headers from the compiler's dependency
# files, so that a miss costs no extra preprocessor run.
unit_cache() {
  if ! command -v ccache >/dev/null 2>&1; then
    echo "test: ccache not found, every unit build compiles the Verilator runtime"
    return
  fi
  export OBJCACHE=ccache CCACHE_DIR=$build/ccache_unit CCACHE_DEPEND=true CCACHE_NOHASHDIR=true
  mkdir -p "$CCACHE_DIR"
  local warm=$build/runtime_warm coverage=""
  [ "$CRN_COVERAGE" = 1 ] && coverage="--coverage-line --coverage-user"
  rm -rf "$warm"
  mkdir -p "$warm"
  # Compile the runtime once before the suites start side by side. The delay
  # makes Verilator link its timing runtime, as every testbench does.
  printf 'module crn_runtime_warm;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n' \
    >"$warm/crn_runtime_warm.sv"
  # shellcheck disable=SC2086
  if ! nice -n 3 verilator $coverage --binary --timing -j "$unit_jobs" --Mdir "$warm/obj" \
      "$warm/crn_runtime_warm.sv" >"$warm/build.log" 2>&1; then
    echo "test: the Verilator runtime did not compile ahead of the suites, see $warm/build.log"
  fi
}

# Running unit suites among the given process IDs
running() {
  local pid count=0
  for pid in "$@"; do
    kill -0 "$pid" 2>/dev/null && count=$((count + 1))
  done
  echo "$count"
}

# Unit suites, the longest first
units="core enc ctrl secded_code dma arq rx ram recovery stats unload model crc regs_header"
cores=$(nproc 2>/dev/null || echo 2)
slots=${CRN_SUITE_JOBS:-$cores}
unit_jobs=${CRN_UNIT_JOBS:-2}

echo "test: starting every suite, seed $seed, coverage $([ "$CRN_COVERAGE" = 1 ] && echo on || echo off)"
echo "test: top level first, then the unit suites $slots at a time with $unit_jobs build jobs each"
run_suite --progress top dv/top/run.sh all "$seed" &
top_pid=$!
unit_cache
unit_pids=()
for name in $units; do
  while [ "$(running "${unit_pids[@]}")" -ge "$slots" ]; do
    sleep 1
  done
  low_unit "$name" &
  unit_pids+=($!)
done
for pid in "$top_pid" "${unit_pids[@]}"; do
  wait "$pid" || status=1
done

# A suite that wrote no result file failed
for name in top vectors core model ram secded_code regs_header ctrl stats crc dma unload rx recovery arq enc; do
  if [ ! -s "$build/results/test_$name.txt" ]; then
    echo "FAIL $name: no result file"
    echo "0 passed, 1 failed" >"$build/results/test_$name.txt"
    status=1
  fi
done
exit $status
