#!/usr/bin/env bash
# Build and run the DMA engine testbench
# Usage: dv/dma/run.sh [BUILD] [SEED] [+phases=DIGITS]
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build}/dma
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
echo "dma: building"
# shellcheck disable=SC2086
if ! prebuilt "$build/obj/Vtb_crn_dma" && ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-0}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --top-module tb_crn_dma --Mdir "$build/obj" -Idv/dma \
    rtl/lint/waivers.vlt dv/dma/waivers.vlt \
    rtl/crn_pkg.sv rtl/common/crn_secded_enc.sv rtl/common/crn_secded_dec.sv \
    rtl/common/crn_ram_1r1w.sv -f dv/macros/macros.f \
    rtl/dma/crn_dma_rd.sv rtl/dma/crn_dma_wr.sv \
    dv/chk/crn_dma_rd_chk.sv dv/chk/crn_dma_wr_chk.sv \
    dv/dma/crn_axi_mem_model.sv dv/dma/tb_crn_dma.sv >"$build/build.log" 2>&1; then
  grep -E "%(Error|Warning)" "$build/build.log" | head -30
  echo "FAIL tb_crn_dma (build)"
  exit 1
fi
echo "dma: running seed $seed"
"$build/obj/Vtb_crn_dma" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/tb_crn_dma.dat") ${CRN_SIM_PLUSARGS:-} "${@:3}" | tee "$build/run.log"
grep -q "^PASS tb_crn_dma" "$build/run.log"
