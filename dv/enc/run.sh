#!/usr/bin/env bash
# Build and run the encoder core unit test
set -u
build=${1:-build/enc}
seed=${2:-1}
only=${3:-}
mkdir -p "$build"
root=$(cd "$(dirname "$0")/../.." && pwd)
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }
echo "enc: generating vectors"
python3 "$root/dv/enc/gen_enc_vectors.py" --out "$build/enc_vectors.txt" --seed "$seed" \
    --only "$only" || { echo "FAIL tb_crn_enc_core (vector generation)"; echo "0 passed, 1 failed"; exit 1; }
echo "enc: building"
# shellcheck disable=SC2086
if ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" --x-assign unique \
    --x-initial unique -Wno-fatal --top-module tb_crn_enc_core --Mdir "$build/obj" \
    "$root/rtl/crn_pkg.sv" "$root/rtl/tx/crn_enc_pkg.sv" "$root/rtl/core/crn_shift.sv" \
    "$root/rtl/tx/crn_enc_core.sv" "$root/dv/chk/crn_shift_chk.sv" \
    "$root/dv/chk/crn_enc_core_chk.sv" "$root/dv/enc/tb_crn_enc_core.sv" \
    "$root/dv/enc/binds.sv" >"$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "FAIL tb_crn_enc_core (build)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "enc: running"
"$build/obj/Vtb_crn_enc_core" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/tb_crn_enc_core.dat") \
  +vectors="$build/enc_vectors.txt" | tee "$build/run.log"
if grep -q "^PASS tb_crn_enc_core" "$build/run.log"; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
  exit 1
fi
