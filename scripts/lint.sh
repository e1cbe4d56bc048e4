#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -u
build=${1:-build}
out=$build/lint
mkdir -p "$out" "$build/results"
passed=0
failed=0
builds="default no_encoder no_arq no_stats"

# One check into its own log, with its verdict in a file
lint_verilator() {
  local name=$1
  if verilator --lint-only -Wall --top-module crn_top rtl/lint/waivers.vlt \
      -f "rtl/build_$name.f" -f dv/macros/macros.f >"$out/verilator_$name.log" 2>&1; then
    echo "PASS lint verilator $name" >"$out/verilator_$name.txt"
  else
    {
      echo "FAIL lint verilator $name (see $out/verilator_$name.log)"
      head -40 "$out/verilator_$name.log"
    } >"$out/verilator_$name.txt"
  fi
}

lint_slang() {
  local name=$1
  if slang --top crn_top -f "rtl/build_$name.f" -f dv/macros/macros.f \
      >"$out/slang_$name.log" 2>&1 && ! grep -q "warning:" "$out/slang_$name.log"; then
    echo "PASS lint slang $name" >"$out/slang_$name.txt"
  else
    {
      echo "FAIL lint slang $name (see $out/slang_$name.log)"
      grep -E "error|warning" "$out/slang_$name.log" | head -40
    } >"$out/slang_$name.txt"
  fi
}

# Wait for a free core
free_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
}

# Run the checks side by side, one per core, because each is single-threaded
slots=${CRN_LINT_JOBS:-$(nproc 2>/dev/null || echo 2)}
echo "lint: verilator and slang on $builds, $slots at a time"
for name in $builds; do
  rm -f "$out/verilator_$name.txt" "$out/slang_$name.txt"
  free_slot
  lint_verilator "$name" &
  free_slot
  lint_slang "$name" &
done
wait

for name in $builds; do
  for tool in verilator slang; do
    verdict=$out/${tool}_$name.txt
    if [ ! -s "$verdict" ]; then
      echo "FAIL lint $tool $name (no verdict)"
      failed=$((failed + 1))
    elif head -1 "$verdict" | grep -q '^PASS'; then
      cat "$verdict"
      passed=$((passed + 1))
    else
      cat "$verdict"
      failed=$((failed + 1))
    fi
  done
done
echo "$passed passed, $failed failed" | tee "$build/results/lint.txt"
[ "$failed" -eq 0 ]
