#!/usr/bin/env bash
# Build and run the ARQ combiner testbench
#
# Usage: dv/rx/run_arq.sh [BUILD] [SEED] [TEST...]
# Tests are merge, rate, abort, race, error and ecc, all by default or from ARQ_TESTS.
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/arq}"
build=$(cd "${1:-build/arq}" && pwd)
seed=${2:-1}
shift 2 2>/dev/null || shift $#
tests=${*:-${ARQ_TESTS:-merge rate abort race error ecc}}
time_limit=${CRN_RX_TIME_LIMIT:-600}
jobs=${CRN_JOBS:-2}
cd "$root"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }

passed=0
failed=0

pass() {
  echo "PASS $1"
  passed=$((passed + 1))
}

fail() {
  echo "FAIL $1: $2"
  failed=$((failed + 1))
}

fail_all() {
  local test
  for test in $tests; do fail "arq_$test" "$1"; done
  echo "$passed passed, $failed failed"
  exit 1
}

# Write vectors from the reference model
echo "arq: generating vectors"
if ! python3 dv/rx/gen_arq_vectors.py --out "$build/arq.txt" >"$build/vectors.log" 2>&1; then
  tail -5 "$build/vectors.log"
  fail_all "vector generation"
fi

# Build once, fail on any warning
echo "arq: building tb_crn_arq"
# shellcheck disable=SC2086
if ! prebuilt "$build/tb_crn_arq/Vtb_crn_arq" && ! verilator $coverage --binary --timing --assert -Wall -j "$jobs" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --top-module tb_crn_arq --Mdir "$build/tb_crn_arq" -Idv/rx \
    rtl/lint/waivers.vlt dv/rx/waivers.vlt dv/rx/arq_waivers.vlt dv/dma/waivers.vlt \
    rtl/crn_pkg.sv rtl/common/crn_secded_enc.sv rtl/common/crn_secded_dec.sv \
    rtl/common/crn_ram_1r1w.sv -f dv/macros/macros.f \
    rtl/dma/crn_dma_rd.sv rtl/rx/crn_derate.sv rtl/rx/crn_arq_combine.sv \
    dv/dma/crn_axi_mem_model.sv dv/chk/crn_dma_rd_chk.sv dv/chk/crn_derate_chk.sv \
    dv/chk/crn_arq_combine_chk.sv dv/rx/tb_crn_arq.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -20
  fail_all "build, see $build/build.log"
fi

# Run each test on its own, pass only on its PASS line and a clean exit
for test in $tests; do
  log=$build/$test.log
  echo "arq: running $test, seed $seed"
  (cd "$build" && timeout "$time_limit" "$build/tb_crn_arq/Vtb_crn_arq" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +test="$test" $(covfile "$build/$test.dat") ${CRN_SIM_PLUSARGS:-} \
    +vectors="$build/arq.txt") 2>&1 | tee "$log" | sed -u 's/^/  /'
  rc=${PIPESTATUS[0]}
  if [ "$rc" -eq 124 ]; then
    fail "arq_$test" "time-out after $time_limit s"
  elif [ "$rc" -ne 0 ]; then
    fail "arq_$test" "simulator exit $rc"
  elif grep -q "^FAIL" "$log" || ! grep -q "^PASS $test\$" "$log"; then
    fail "arq_$test" "see $log"
  else
    pass "arq_$test"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
