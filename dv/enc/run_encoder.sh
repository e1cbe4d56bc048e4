#!/usr/bin/env bash
# Build the transmit path testbench and run its tests
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
build=${1:-build/encoder}
seed=${2:-1}
tests=${3:-codes alternate errors ecc abort abort_held abort_mid stale lru partial}
# CRN_ENC_LANES builds the testbench at another width, 256 for the use case 1 code
lanes=${CRN_ENC_LANES:-64}
mkdir -p "$build"
build=$(cd "$build" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
echo "encoder: building at $lanes lanes"
if ! prebuilt "$build/obj/Vtb_crn_encoder" && ! (cd "$root" && verilator --binary --timing --assert -Wall -j "${CRN_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique -Wno-fatal --top-module tb_crn_encoder -GLANES="$lanes" --Mdir "$build/obj" \
    -I"$root/dv/enc" \
    -f dv/macros/macros.f "$root/rtl/crn_pkg.sv" "$root/rtl/tx/crn_enc_pkg.sv" \
    "$root/rtl/common/crn_ram_1r1w.sv" \
    "$root/rtl/rx/crn_crc32.sv" "$root/rtl/core/crn_shift.sv" \
    "$root/rtl/tx/crn_enc_in.sv" "$root/rtl/tx/crn_enc_pack.sv" "$root/rtl/tx/crn_enc_table.sv" \
    "$root/rtl/tx/crn_enc_core.sv" "$root/rtl/tx/crn_enc_out.sv" "$root/rtl/tx/crn_encoder.sv" \
    "$root/dv/chk/crn_shift_chk.sv" "$root/dv/chk/crn_enc_core_chk.sv" \
    "$root/dv/chk/crn_enc_in_chk.sv" "$root/dv/chk/crn_enc_pack_chk.sv" \
    "$root/dv/chk/crn_enc_table_chk.sv" "$root/dv/chk/crn_enc_out_chk.sv" \
    "$root/dv/enc/tb_crn_encoder.sv" "$root/dv/enc/binds.sv") >"$build/build.log" 2>&1; then
  grep -E '%Error' "$build/build.log" | head -30
  echo "FAIL tb_crn_encoder (build)"
  echo "0 passed, 1 failed"
  exit 1
fi
passed=0
failed=0
for test in $tests; do
  echo "encoder: running $test"
  if ! python3 "$root/dv/enc/gen_encoder_vectors.py" --out "$build/$test.txt" --test "$test" \
      --seed "$seed" --lanes "$lanes" >"$build/$test.log" 2>&1; then
    echo "FAIL tb_crn_encoder $test (vector generation)"
    failed=$((failed + 1))
    continue
  fi
  "$build/obj/Vtb_crn_encoder" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test" \
    +vectors="$build/$test.txt" ${CRN_SIM_PLUSARGS:-} >>"$build/$test.log" 2>&1
  grep -E "ERROR|Assertion|frames, idle|table builds" "$build/$test.log" | head -8
  if grep -q "^PASS tb_crn_encoder $test" "$build/$test.log"; then
    echo "PASS tb_crn_encoder $test"
    passed=$((passed + 1))
  else
    grep -m 1 "^FAIL" "$build/$test.log" || echo "FAIL tb_crn_encoder $test (see $build/$test.log)"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
