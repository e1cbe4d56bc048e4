#!/usr/bin/env bash
# Synthesize one block and time it at the slow corner
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/synth}" && cd "${1:-build/synth}" && pwd)
flow_name=synth
design=${DESIGN:-crn_top}
lanes=${LANES:-256}
top_params="LANES $lanes"
path_count=${PATH_COUNT:-10}
result_file=$out/result.txt
: >"$result_file"
source "$repo/syn/flow_common.sh"

check_tools
filelist=$(pick_filelist "$design")
sources=$out/sources_$design.txt
resolve_sources "$filelist" "$sources"
flow_command "$out" "$sources"

# Synthesize
echo "synth: $design LANES=$lanes from $filelist"
start=$(date +%s)
if ! "${flow[@]}" synth >"$out/synth.log" 2>&1; then
  tail -30 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
fi
echo "synth: done in $(($(date +%s) - start)) s"

results=$out/results/asap7/${design}_lanes$lanes/base
reports=$out/reports/asap7/${design}_lanes$lanes/base
[ -f "$results/1_synth.odb" ] || fail "synthesized database missing"

# Time the netlist at the slow corner
echo "synth: timing at WC"
summary=$out/summary_${design}_lanes$lanes.txt
if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/synth_timing.tcl" \
  CRN_CORNER=WC CRN_SUMMARY="$summary" \
  CRN_PATH_COUNT="$path_count" >"$out/timing.log" 2>&1; then
  tail -30 "$out/timing.log"
  fail "timing failed, see $out/timing.log"
fi
if grep -q "^Error\|^\[ERROR" "$out/timing.log"; then
  fail "timing reported errors, see $out/timing.log"
fi
[ -s "$summary" ] || fail "no timing summary written"

# Add the cell count and area
cells=$(grep -m1 -E "cells$|Number of cells" "$reports/synth_stat.txt" | grep -oE "[0-9]+" | head -1)
area=$(grep -m1 -E "Chip area" "$reports/synth_stat.txt" | grep -oE "[0-9.]+$")
sed -i "3a cells         ${cells:-unknown}\narea          ${area:-unknown} um2" "$summary"
cat "$summary"

# Judge the slack after repair
wns=$(awk '/^wns/ {value = $2} END {print value}' "$summary")
if awk -v wns="$wns" 'BEGIN {exit !(wns < 0)}'; then
  echo "FAIL synth $design LANES=$lanes: WNS $wns ps at WC" | tee -a "$result_file"
  exit 1
fi
echo "PASS synth $design LANES=$lanes: timing met at WC" | tee -a "$result_file"
