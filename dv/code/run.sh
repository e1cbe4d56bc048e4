#!/usr/bin/env bash
# Build and run the code-memory testbenches
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
# Usage: dv/code/run.sh [build folder] [seed] [testbench] [+test=NAME]
# The optional testbench (secded or code) runs that one alone. A plusarg after
# it goes to tb_crn_code, which then runs the validation cases and that test.
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD=${1:-${BUILD:-$ROOT/build/code}}
SEED=${2:-${SEED:-1}}
ONLY=${3:-}
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }

FLAGS=($coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-0}" -MAKEFLAGS OPT_FAST=-O0
  --x-assign unique --x-initial unique)
COMMON=(rtl/lint/waivers.vlt dv/code/lint.vlt rtl/crn_pkg.sv rtl/common/crn_secded_enc.sv
  rtl/common/crn_secded_dec.sv)
status=0
total_passed=0
total_failed=0

# Add one testbench's counts to the total
judge() {
  local name=$1 log=$2 line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  if [ -n "$line" ] && grep -q "^PASS $name\$" "$log"; then
    total_passed=$((total_passed + ${line%% passed*}))
    echo "PASS $name"
  else
    if [ -n "$line" ]; then
      total_passed=$((total_passed + ${line%% passed*}))
      line=${line#*passed, }
      total_failed=$((total_failed + ${line%% failed*}))
    else
      total_failed=$((total_failed + 1))
    fi
    echo "FAIL $name (see $log)"
    status=1
  fi
}

# Count a testbench that did not build or run
broken() {
  echo "FAIL $1 ($2)"
  total_failed=$((total_failed + 1))
  status=1
}

if [ "$ONLY" = code ]; then
  echo "Skipping tb_crn_secded"
else
  echo "Building tb_crn_secded"
  if prebuilt "$BUILD/secded/Vtb_crn_secded" || verilator "${FLAGS[@]}" --top-module tb_crn_secded -Mdir "$BUILD/secded" \
    "${COMMON[@]}" dv/code/crn_secded_tb_width.sv dv/code/tb_crn_secded.sv \
    >"$BUILD/secded_build.log" 2>&1; then
    echo "Running tb_crn_secded"
    timeout 600 "$BUILD/secded/Vtb_crn_secded" +verilator+rand+reset+2 +verilator+seed+"$SEED" $(covfile "$BUILD/tb_crn_secded.dat") ${CRN_SIM_PLUSARGS:-} \
      2>&1 | tee "$BUILD/secded_run.log"
    judge tb_crn_secded "$BUILD/secded_run.log"
  else
    tail -30 "$BUILD/secded_build.log"
    broken tb_crn_secded "build, see $BUILD/secded_build.log"
  fi
fi

if [ "$ONLY" = secded ]; then
  echo "$total_passed passed, $total_failed failed"
  exit $status
fi

echo "Generating validation cases"
if ! python3 dv/code/gen_check_cases.py "$BUILD/check_cases.txt"; then
  broken tb_crn_code "case generation"
  echo "$total_passed passed, $total_failed failed"
  exit 1
fi

echo "Building tb_crn_code"
MACROS=$(sed "s|^|$ROOT/|" dv/macros/macros.f)
# shellcheck disable=SC2086
if prebuilt "$BUILD/code/Vtb_crn_code" || verilator "${FLAGS[@]}" --top-module tb_crn_code -Mdir "$BUILD/code" \
  "${COMMON[@]}" $MACROS rtl/common/crn_ram_1p.sv \
  rtl/code/crn_code_check.sv rtl/code/crn_code_table.sv rtl/code/crn_code_store.sv \
  dv/chk/crn_code_store_chk.sv dv/chk/crn_code_table_chk.sv dv/chk/crn_code_check_chk.sv \
  -Idv/code dv/code/crn_code_binds.sv dv/code/tb_crn_code.sv \
  >"$BUILD/code_build.log" 2>&1; then
  echo "Running tb_crn_code"
  timeout 1200 "$BUILD/code/Vtb_crn_code" +verilator+rand+reset+2 +verilator+seed+"$SEED" \
    $(covfile "$BUILD/tb_crn_code.dat") +cases="$BUILD/check_cases.txt" +seed="$SEED" ${CRN_SIM_PLUSARGS:-} "${@:4}" 2>&1 | tee "$BUILD/code_run.log"
  judge tb_crn_code "$BUILD/code_run.log"
else
  tail -30 "$BUILD/code_build.log"
  broken tb_crn_code "build, see $BUILD/code_build.log"
fi

echo "$total_passed passed, $total_failed failed"
exit $status
