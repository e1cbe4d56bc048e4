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
builds=${ELAB_BUILDS:-default no_encoder no_arq no_stats}

# Elaborate one build into its own log, with its verdict in a file. The builds
# with an option off are read at 64 lanes, because they differ from the default
# build only in the unit left out and flattening four 256-lane cores is slow.
elab_one() {
  local name=$1
  local script="$out/elab_$name.ys"
  local params=""
  [ "$name" != default ] && params="-G LANES=64"
  cat >"$script" <<YS
$macros
read_slang -f rtl/build_$name.f --top crn_top $params
hierarchy -check -top crn_top
proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
YS
  # Limit CPU time, not wall-clock time, so that a machine whose cores are
  # shared with the tests does not end the run early. The wall-clock limit
  # only ends a process that stops using CPU.
  (ulimit -t 1800; timeout 7200 yosys -q -l "$out/elab_$name.log" -s "$script") >/dev/null 2>&1
  local rc=$?
  [ $rc -eq 137 ] || [ $rc -eq 152 ] && rc=124
  if [ $rc -eq 0 ]; then
    echo "PASS elab $name" >"$out/elab_$name.txt"
  elif [ $rc -eq 124 ]; then
    echo "FAIL elab $name (time-out after 1800 s of CPU or 7200 s, see $out/elab_$name.log)" >"$out/elab_$name.txt"
  else
    {
      echo "FAIL elab $name (see $out/elab_$name.log)"
      grep -iE "error|warning|latch|loop|driver" "$out/elab_$name.log" | head -30
    } >"$out/elab_$name.txt"
  fi
}

# Run the builds side by side, one per core, because each Yosys run is
# single-threaded
slots=${CRN_ELAB_JOBS:-$(nproc 2>/dev/null || echo 2)}
echo "elab: $builds, $slots at a time"
for name in $builds; do
  rm -f "$out/elab_$name.txt"
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
  elab_one "$name" &
done
wait

for name in $builds; do
  if [ ! -s "$out/elab_$name.txt" ]; then
    echo "FAIL elab $name (no verdict)"
    failed=$((failed + 1))
  elif head -1 "$out/elab_$name.txt" | grep -q '^PASS'; then
    cat "$out/elab_$name.txt"
    passed=$((passed + 1))
  else
    cat "$out/elab_$name.txt"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed" | tee "$build/results/elab.txt"
[ "$failed" -eq 0 ]
