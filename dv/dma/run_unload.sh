#!/usr/bin/env bash
# Build and run the unload unit testbench
# Usage: dv/dma/run_unload.sh [BUILD] [SEED] [+only=CASE] [+kill=POINT]
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build}/unload
seed=${2:-1}
mkdir -p "$build"
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }
echo "unload: generating vectors"
python3 dv/dma/gen_unload_vectors.py --out "$build/unload_vectors.txt" --seed "$seed" || {
  echo "FAIL tb_crn_unload (vector generation)"; exit 1; }
echo "unload: building"
# shellcheck disable=SC2086
if ! prebuilt "$build/obj/Vtb_crn_unload" && ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --top-module tb_crn_unload --Mdir "$build/obj" -Idv/dma \
    rtl/lint/waivers.vlt dv/dma/waivers.vlt \
    rtl/crn_pkg.sv rtl/common/crn_secded_enc.sv rtl/common/crn_secded_dec.sv \
    rtl/common/crn_ram_1r1w.sv -f dv/macros/macros.f dv/macros/crn_ram_1r1w_flip.sv \
    rtl/rx/crn_crc32.sv rtl/rx/crn_unload.sv rtl/rx/crn_unload_ctrl.sv rtl/rx/crn_unload_pack.sv \
    rtl/rx/crn_unload_queue.sv dv/chk/crn_unload_chk.sv dv/chk/crn_unload_ctrl_chk.sv \
    dv/chk/crn_unload_queue_chk.sv \
    dv/dma/tb_crn_unload.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -30
  echo "FAIL tb_crn_unload (build)"
  exit 1
fi
echo "unload: running seed $seed"
"$build/obj/Vtb_crn_unload" +verilator+rand+reset+2 +verilator+seed+"$seed" $(covfile "$build/tb_crn_unload.dat") ${CRN_SIM_PLUSARGS:-} \
  +vectors="$build/unload_vectors.txt" "${@:3}" | tee "$build/run.log"
grep -q "^PASS tb_crn_unload" "$build/run.log"
