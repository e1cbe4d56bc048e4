#!/usr/bin/env bash
# Run the egress from X in Icarus with only the reset applied
set -u
build=${1:-build/enc_reset}
lanes=${CRN_ENC_LANES:-32}
mkdir -p "$build"
root=$(cd "$(dirname "$0")/../.." && pwd)
if ! command -v iverilog >/dev/null 2>&1 || ! command -v vvp >/dev/null 2>&1; then
  echo "FAIL tb_crn_enc_out_reset (iverilog or vvp not found)"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "enc_out_reset: building at $lanes lanes"
if ! iverilog -g2012 -Wall -Ptb_crn_enc_out_reset.LANES="$lanes" -s tb_crn_enc_out_reset -o "$build/tb.vvp" \
    "$root/rtl/crn_pkg.sv" "$root/rtl/tx/crn_enc_pkg.sv" "$root/rtl/tx/crn_enc_out.sv" \
    "$root/dv/enc/tb_crn_enc_out_reset.sv" >"$build/build.log" 2>&1; then
  grep -E "error|Error" "$build/build.log" | head -20
  echo "FAIL tb_crn_enc_out_reset (build)"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "enc_out_reset: running"
vvp -n "$build/tb.vvp" | tee "$build/run.log"
if grep -q "^PASS tb_crn_enc_out_reset" "$build/run.log"; then
  echo "1 passed, 0 failed"
else
  grep -q "^FAIL tb_crn_enc_out_reset" "$build/run.log" || echo "FAIL tb_crn_enc_out_reset (no result)"
  echo "0 passed, 1 failed"
  exit 1
fi
