#!/usr/bin/env bash
# Run every unit and top-level test suite on fixed seeds
set -u
build=${1:-build}
seed=${2:-1}
mkdir -p "$build/results"
status=0

run_suite() {
  local name=$1
  shift
  local log=$build/results/test_$name.log
  echo "test: $name"
  if [ ! -e "$1" ] && ! command -v "$1" >/dev/null 2>&1; then
    echo "FAIL $name: $1 not found"
    echo "0 passed, 1 failed" >"$build/results/test_$name.txt"
    status=1
    return
  fi
  "$@" >"$log" 2>&1
  local rc=$?
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  grep -E '^(PASS|FAIL|KNOWN)' "$log" | sed "s/^/  /"
  if [ -z "$line" ]; then
    echo "FAIL $name: no result line (exit $rc), see $log"
    tail -20 "$log"
    line="0 passed, 1 failed"
  elif [ $rc -ne 0 ] && [[ $line == *" 0 failed" ]]; then
    echo "FAIL $name: exit $rc with no failed test, see $log"
    line="${line%% passed*} passed, 1 failed"
  fi
  echo "$line" >"$build/results/test_$name.txt"
  echo "$name: $line"
  [[ $line == *" 0 failed" ]] || status=1
}

run_suite model python3 dv/model/selftest.py
run_suite vectors python3 dv/model/gen_core_vectors.py --out "$build/vectors" --check
run_suite ram dv/common_tb/run.sh "$build/common_tb" "$seed"
run_suite secded_code dv/code/run.sh "$build/code" "$seed"
run_suite regs_header python3 scripts/gen_regs.py --check
run_suite ctrl dv/ctrl/run.sh "$build/ctrl" "$seed"
run_suite crc dv/crc/run.sh "$build/crc" "$seed"
run_suite dma dv/dma/run.sh "$build/dma" "$seed"
run_suite unload dv/dma/run_unload.sh "$build/unload" "$seed"
run_suite rx dv/rx/run.sh "$build/rx" "$seed"
run_suite enc dv/enc/run.sh "$build/enc" "$seed"
run_suite core dv/core/run.sh "$build/core" "$build/vectors" "$seed"
run_suite top dv/top/run.sh all "$seed"
exit $status
