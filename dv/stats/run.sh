#!/usr/bin/env bash
# Build and run the statistics counter testbench
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build/stats}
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
echo "stats: building in $build"
# Waivers: the testbench updates its reference with blocking assignments in a clocked
# process, and the package holds parameters of other units
# shellcheck disable=SC2086
if ! prebuilt "$build/obj/tb_crn_stats" && ! verilator $coverage --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
    --x-assign unique --x-initial unique -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
    --top-module tb_crn_stats --Mdir "$build/obj" -o tb_crn_stats \
    dv/stats/waivers.vlt rtl/crn_pkg.sv rtl/ctrl/crn_stats_counter.sv rtl/ctrl/crn_stats.sv \
    dv/chk/crn_stats_counter_chk.sv dv/stats/crn_stats_binds.sv \
    dv/stats/tb_crn_stats.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -40
  echo "FAIL tb_crn_stats build"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "stats: running with seed $seed"
"$build/obj/tb_crn_stats" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/tb_crn_stats.dat") ${CRN_SIM_PLUSARGS:-} | tee "$build/run.log"
# An assertion stops the simulation before its result line
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$build/run.log"; then
  echo "FAIL tb_crn_stats stopped early, see $build/run.log"
  echo "0 passed, 1 failed"
  exit 1
fi
grep -qE '^[0-9]+ passed, 0 failed' "$build/run.log"
