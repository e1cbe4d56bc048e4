#!/usr/bin/env bash
# Build and run the RAM wrapper testbench
set -u
build=${1:-build/common_tb}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }
echo "common_tb: building in $build"
# Waivers: the testbench checkers use blocking waits and plain initial blocks
# shellcheck disable=SC2086
if ! verilator $coverage --binary --timing --assert -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
    -Wno-INITIALDLY -Wno-BLKSEQ -Wno-UNUSEDPARAM \
    --x-assign unique --x-initial unique -j "${CRN_JOBS:-0}" -MAKEFLAGS OPT_FAST=-O0 --timescale 1ns/100ps \
    --top-module crn_ram_tb --Mdir "$build/obj" -o crn_ram_tb \
    -f "$root/dv/macros/macros.f" -f "$root/dv/macros/flip.f" \
    "$root/rtl/common/crn_ram_1p.sv" "$root/rtl/common/crn_ram_1r1w.sv" \
    "$root/rtl/common/crn_rst_sync.sv" \
    "$root/dv/common_tb/ram_1p_check.sv" "$root/dv/common_tb/ram_1r1w_check.sv" \
    "$root/dv/common_tb/crn_ram_tb.sv" >"$build/build.log" 2>&1; then
  cat "$build/build.log" | head -60
  echo "FAIL common_tb build"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "common_tb: running with seed $seed"
"$build/obj/crn_ram_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" $(covfile "$build/crn_ram_tb.dat")
