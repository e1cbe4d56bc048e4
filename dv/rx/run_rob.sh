#!/usr/bin/env bash
# Build and run the reorder buffer fault event testbench
#
# Usage: dv/rx/run_rob.sh [BUILD] [SEED]
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/robtests}"
build=$(cd "${1:-build/robtests}" && pwd)
seed=${2:-1}
cd "$root"

echo "rob: building tb_crn_rob"
if ! prebuilt "$build/obj/Vtb_crn_rob" && ! verilator --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --top-module tb_crn_rob --Mdir "$build/obj" \
    rtl/lint/waivers.vlt dv/rx/waivers.vlt -f dv/macros/macros.f \
    rtl/crn_pkg.sv rtl/common/crn_ram_1r1w.sv rtl/common/crn_secded_enc.sv \
    rtl/common/crn_secded_dec.sv rtl/ctrl/crn_log_hold.sv rtl/rx/crn_rob.sv \
    dv/chk/crn_rob_chk.sv dv/chk/crn_log_hold_chk.sv dv/macros/crn_ram_1r1w_flip.sv \
    dv/rx/tb_crn_rob.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -20
  echo "FAIL rob_events: build, see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "rob: running with seed $seed"
(cd "$build" && timeout 600 "$build/obj/Vtb_crn_rob" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" ${CRN_SIM_PLUSARGS:-}) >"$build/run.log" 2>&1
rc=$?
sed 's/^/  /' "$build/run.log"
if [ $rc -ne 0 ] || grep -q "^FAIL" "$build/run.log" || ! grep -q "^PASS rob_events$" "$build/run.log"; then
  echo "FAIL rob_events: see $build/run.log"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "PASS rob_events"
echo "1 passed, 0 failed"
