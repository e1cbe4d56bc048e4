#!/usr/bin/env bash
# Elaborate every shipped build in Yosys and check for latches, loops and bad drivers
set -u
build=${1:-build}
out=$build/elab
mkdir -p "$out" "$build/results"
passed=0
failed=0
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
if [ ! -d "$platform" ]; then
  echo "FAIL elab: ASAP7 macro Liberty files not found at $platform"
  echo "0 passed, 1 failed" | tee "$build/results/elab.txt"
  exit 1
fi
macros=""
# Read the macros as black boxes from their Liberty views, because the
# platform's behavioural 1R1W models use one-port pin names
for f in "$platform"/fakeram*.lib "$platform"/fakeregfile*.lib; do
  macros="$macros read_liberty -lib $f;"
done
for name in ${ELAB_BUILDS:-default}; do
  echo "elab: $name"
  script="$out/elab_$name.ys"
  cat >"$script" <<YS
$macros
read_slang -f rtl/build_$name.f --top crn_top
hierarchy -check -top crn_top
proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
YS
  if timeout 900 yosys -q -l "$out/elab_$name.log" -s "$script" >/dev/null 2>&1; then
    echo "PASS elab $name"
    passed=$((passed + 1))
  else
    echo "FAIL elab $name (see $out/elab_$name.log)"
    grep -iE "error|warning|latch|loop|driver" "$out/elab_$name.log" | head -30
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed" | tee "$build/results/elab.txt"
[ "$failed" -eq 0 ]
