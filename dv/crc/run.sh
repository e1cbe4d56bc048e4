#!/usr/bin/env bash
# Build and run the CRC-32 unit test
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build}/crc
seed=${2:-1}
mkdir -p "$build"
root=$(cd "$(dirname "$0")/../.." && pwd)
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }
echo "crc: generating vectors"
python3 "$root/dv/crc/gen_crc_vectors.py" --out "$build/crc_vectors.txt" --seed "$seed" || {
  echo "FAIL tb_crn_crc32 (vector generation)"; exit 1; }
echo "crc: building"
# shellcheck disable=SC2086
if ! prebuilt "$build/obj/Vtb_crn_crc32" && ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-0}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique \
    -Wno-fatal --top-module tb_crn_crc32 --Mdir "$build/obj" \
    "$root/rtl/crn_pkg.sv" "$root/rtl/rx/crn_crc32.sv" "$root/dv/crc/tb_crn_crc32.sv" \
    >"$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "FAIL tb_crn_crc32 (build)"
  exit 1
fi
echo "crc: running"
"$build/obj/Vtb_crn_crc32" +verilator+rand+reset+2 +verilator+seed+"$seed" $(covfile "$build/tb_crn_crc32.dat") ${CRN_SIM_PLUSARGS:-} \
  +vectors="$build/crc_vectors.txt" | tee "$build/run.log"
grep -q "^PASS tb_crn_crc32" "$build/run.log"
