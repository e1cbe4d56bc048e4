#!/usr/bin/env bash
# Build and run the encoder core and transmit path tests
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build/enc}
seed=${2:-1}
only=${3:-}
parts=${4:-core encoder encoder32 reset}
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
if ! prebuilt "$build/obj/Vtb_crn_enc_core" && ! verilator $coverage --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique -Wno-fatal --top-module tb_crn_enc_core --Mdir "$build/obj" \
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
"$build/obj/Vtb_crn_enc_core" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(covfile "$build/tb_crn_enc_core.dat") ${CRN_SIM_PLUSARGS:-} \
  +vectors="$build/enc_vectors.txt" | tee "$build/run.log"
passed=0
failed=0
if grep -q "^PASS tb_crn_enc_core" "$build/run.log"; then
  passed=1
else
  failed=1
fi

# Add the result line of a part's log to the counts
count_part() {
  local name=$1 log=$2 line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "FAIL $name (no result line)"
    failed=$((failed + 1))
  else
    passed=$((passed + $(cut -d' ' -f1 <<<"$line")))
    failed=$((failed + $(cut -d' ' -f3 <<<"$line")))
  fi
}

# Transmit path around the core, at 64 lanes and at the smallest build
if [[ " $parts " == *" encoder "* ]]; then
  echo "enc: transmit path"
  "$root/dv/enc/run_encoder.sh" "$build/encoder" "$seed" | tee "$build/encoder.log"
  count_part tb_crn_encoder "$build/encoder.log"
fi
if [[ " $parts " == *" encoder32 "* ]]; then
  echo "enc: transmit path at 32 lanes"
  # Compile this build without optimization, because its tests run for about
  # two seconds and the C++ compile is most of its cost
  CRN_ENC_LANES=32 MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0" \
    "$root/dv/enc/run_encoder.sh" "$build/encoder32" "$seed" |
    sed -u 's/^\(PASS\|FAIL\) tb_crn_encoder /\1 tb_crn_encoder lanes32 /' | tee "$build/encoder32.log"
  count_part "tb_crn_encoder lanes32" "$build/encoder32.log"
fi

# Egress outputs from X after reset, in a four-state simulator
if [[ " $parts " == *" reset "* ]]; then
  echo "enc: egress from reset"
  "$root/dv/enc/run_reset.sh" "$build/reset" | tee "$build/reset.log"
  count_part tb_crn_enc_out_reset "$build/reset.log"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
