#!/usr/bin/env bash
# Build and run the control block testbench
# Usage: dv/ctrl/run.sh [BUILD] [SEED] [+test=NAME]
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build/ctrl}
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
echo "ctrl: building in $build"
# Waivers: the testbench models update shared queues with blocking assignments in clocked
# processes, checkers see more of a unit than they test, and assertions sample the reset that
# the flops use asynchronously
# shellcheck disable=SC2086
if ! prebuilt "$build/obj/tb_crn_ctrl" && ! verilator $coverage --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-INITIALDLY \
    -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
    --x-assign unique --x-initial unique -j "${CRN_JOBS:-0}" -MAKEFLAGS OPT_FAST=-O0 \
    -Idv/ctrl --top-module tb_crn_ctrl --Mdir "$build/obj" -o tb_crn_ctrl \
    dv/ctrl/waivers.vlt rtl/crn_pkg.sv \
    rtl/ctrl/crn_regs_decode.sv rtl/ctrl/crn_regs.sv rtl/ctrl/crn_ring_mgr.sv rtl/ctrl/crn_cq.sv \
    rtl/ctrl/crn_irq.sv rtl/ctrl/crn_fault_log.sv rtl/ctrl/crn_log_hold.sv rtl/ctrl/crn_ctrl.sv \
    dv/chk/crn_regs_chk.sv dv/chk/crn_ring_mgr_chk.sv dv/chk/crn_cq_chk.sv \
    dv/chk/crn_irq_chk.sv dv/chk/crn_fault_log_chk.sv dv/chk/crn_log_hold_chk.sv dv/chk/crn_ctrl_chk.sv \
    dv/ctrl/tb_crn_ctrl.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -40
  echo "FAIL tb_crn_ctrl build"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "ctrl: running with seed $seed"
"$build/obj/tb_crn_ctrl" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/tb_crn_ctrl.dat") ${CRN_SIM_PLUSARGS:-} "${@:3}" | tee "$build/run.log"
# An assertion stops the simulation before its result line
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$build/run.log"; then
  echo "FAIL tb_crn_ctrl stopped early, see $build/run.log"
  echo "0 passed, 1 failed"
  exit 1
fi
grep -qE '^[0-9]+ passed, 0 failed' "$build/run.log"
