#!/usr/bin/env bash
# Build and run the receive path testbenches
#
# Usage: dv/rx/run.sh [BUILD] [SEED] [TEST]
# TEST (derate, rx_path or rx_abort) runs that test alone.
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/rxtests}"
build=$(cd "${1:-build/rxtests}" && pwd)
seed=${2:-1}
only=${3:-}
time_limit=${CRN_RX_TIME_LIMIT:-600}
cd "$root"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }

passed=0
failed=0

# Whether a test is selected
wanted() {
  [ -z "$only" ] || [ "$only" = "$1" ]
}

pass() {
  echo "PASS $1"
  passed=$((passed + 1))
}

fail() {
  echo "FAIL $1: $2"
  failed=$((failed + 1))
}

# Design files from the top-level list, without the top itself
if [ ! -f rtl/crn_top.f ] || [ ! -f dv/macros/macros.f ]; then
  fail derate "file list missing"
  fail rx_path "file list missing"
  fail rx_abort "file list missing"
  echo "$passed passed, $failed failed"
  exit 1
fi
grep -v '^rtl/crn_top\.sv$' rtl/crn_top.f >"$build/rtl.f"

# Build one testbench, return non-zero on any warning or error
build_tb() {
  local top=$1
  shift
  prebuilt "$build/$top/V$top" && return 0
  echo "rx: building $top"
  # shellcheck disable=SC2086
  if ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      --top-module "$top" --Mdir "$build/$top" -Idv/rx \
      rtl/lint/waivers.vlt dv/rx/waivers.vlt \
      -f dv/macros/macros.f -f "$build/rtl.f" "$@" >"$build/$top.build.log" 2>&1; then
    grep -E "%(Error|Warning)" "$build/$top.build.log" | head -20
    return 1
  fi
}

# Run one test, pass only on its PASS line and a clean exit
run_tb() {
  local name=$1
  local top=$2
  shift 2
  local log=$build/$name.log
  echo "rx: running $name, seed $seed"
  # Indent the simulator output so that only this script's result lines start a line
  (cd "$build" && timeout "$time_limit" "$build/$top/V$top" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/$name.dat") ${CRN_SIM_PLUSARGS:-} "$@") 2>&1 | tee "$log" | sed -u 's/^/  /'
  local rc=${PIPESTATUS[0]}
  if [ $rc -eq 124 ]; then
    fail "$name" "time-out after $time_limit s"
  elif [ $rc -ne 0 ]; then
    fail "$name" "simulator exit $rc"
  elif grep -q "^FAIL" "$log" || ! grep -q "^PASS $name\$" "$log"; then
    fail "$name" "see $log"
  else
    pass "$name"
  fi
}

# Gearbox against the reference model's de-rate function
if ! wanted derate; then
  echo "rx: derate not selected"
elif ! python3 dv/rx/gen_derate_vectors.py --out "$build/derate.txt" >"$build/derate_vectors.log" 2>&1; then
  tail -5 "$build/derate_vectors.log"
  fail derate "vector generation"
elif ! build_tb tb_crn_derate dv/chk/crn_derate_chk.sv dv/rx/tb_crn_derate.sv; then
  fail derate "build, see $build/tb_crn_derate.build.log"
else
  run_tb derate tb_crn_derate +vectors="$build/derate.txt"
fi

# Ingress, dispatcher and reorder buffer with behavioural neighbours
if ! wanted rx_path && ! wanted rx_abort; then
  echo "rx: rx_path and rx_abort not selected"
elif ! build_tb tb_crn_rx dv/chk/crn_rob_chk.sv dv/chk/crn_dispatch_chk.sv dv/chk/crn_disp_cores_chk.sv \
    dv/chk/crn_ingress_chk.sv dv/chk/crn_mem_src_chk.sv dv/chk/crn_derate_chk.sv dv/rx/tb_crn_rx.sv; then
  fail rx_path "build, see $build/tb_crn_rx.build.log"
  fail rx_abort "build, see $build/tb_crn_rx.build.log"
else
  wanted rx_path && run_tb rx_path tb_crn_rx
  wanted rx_abort && run_tb rx_abort tb_crn_rx +abort
fi

# Reorder buffer fault events with the log held
if dv/rx/run_rob.sh "$build/rob" "$seed" >"$build/rob_events.log" 2>&1; then
  pass rob_events
else
  fail rob_events "see $build/rob_events.log"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
