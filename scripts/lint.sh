#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -u
build=${1:-build}
out=$build/lint
mkdir -p "$out" "$build/results"
passed=0
failed=0
builds="default no_encoder no_arq no_stats"
for name in $builds; do
  flist=rtl/build_$name.f
  echo "lint: verilator $name"
  if verilator --lint-only -Wall --top-module crn_top rtl/lint/waivers.vlt \
      -f "$flist" -f dv/macros/macros.f >"$out/verilator_$name.log" 2>&1; then
    echo "PASS lint verilator $name"
    passed=$((passed + 1))
  else
    echo "FAIL lint verilator $name (see $out/verilator_$name.log)"
    head -40 "$out/verilator_$name.log"
    failed=$((failed + 1))
  fi
  echo "lint: slang $name"
  if slang --top crn_top -f "$flist" -f dv/macros/macros.f \
      >"$out/slang_$name.log" 2>&1 && ! grep -q "warning:" "$out/slang_$name.log"; then
    echo "PASS lint slang $name"
    passed=$((passed + 1))
  else
    echo "FAIL lint slang $name (see $out/slang_$name.log)"
    grep -E "error|warning" "$out/slang_$name.log" | head -40
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed" | tee "$build/results/lint.txt"
[ "$failed" -eq 0 ]
