#!/usr/bin/env bash
# Synthesize one block, time it at the slow corner, and count the cells of each build
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/synth}" && cd "${1:-build/synth}" && pwd)
flow_name=synth
design=${DESIGN:-crn_top}
lanes=${LANES:-256}
path_count=${PATH_COUNT:-10}
result_file=$out/result.txt
: >"$result_file"
source "$repo/syn/flow_common.sh"

# Builds of crn_top, each with one option off by top-level parameter
if [ "$design" = crn_top ]; then
  builds=${SYNTH_BUILDS:-default no_encoder no_arq no_stats}
else
  builds=default
fi

build_params() {
  case "$1" in
    default) echo "" ;;
    no_encoder) echo "ENABLE_ENCODER 0" ;;
    no_arq) echo "ENABLE_ARQ 0" ;;
    no_stats) echo "ENABLE_STATS 0" ;;
    *) fail "unknown build $1" ;;
  esac
}

check_tools
filelist=$(pick_filelist "$design")
sources=$out/sources_$design.txt
resolve_sources "$filelist" "$sources"
cell_table=$out/cells.txt
: >"$cell_table"

for build in $builds; do
  top_params="LANES $lanes $(build_params "$build")"
  work=$out
  [ "$build" != default ] && work=$out/$build
  mkdir -p "$work"
  flow_command "$work" "$sources"

  # Synthesize
  echo "synth: $design $build LANES=$lanes from $filelist"
  start=$(date +%s)
  if ! "${flow[@]}" synth >"$work/synth.log" 2>&1; then
    tail -30 "$work/synth.log"
    fail "synthesis of $build failed, see $work/synth.log"
  fi
  echo "synth: $build done in $(($(date +%s) - start)) s"

  results=$work/results/asap7/${design}_lanes$lanes/base
  reports=$work/reports/asap7/${design}_lanes$lanes/base
  [ -f "$results/1_synth.odb" ] || fail "synthesized database of $build missing"

  # Count the cells and area
  cells=$(grep -m1 -E "cells$|Number of cells" "$reports/synth_stat.txt" | grep -oE "[0-9]+" | head -1)
  area=$(grep -m1 -E "Chip area" "$reports/synth_stat.txt" | grep -oE "[0-9.]+$")
  [ -n "$cells" ] || fail "no cell count for $build in $reports/synth_stat.txt"
  printf '%-12s %10s cells %14s um2\n' "$build" "$cells" "${area:-unknown}" | tee -a "$cell_table"

  # Time the default build only, the others differ by a unit left out
  [ "$build" = default ] || continue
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
  sed -i "3a cells         ${cells}\narea          ${area:-unknown} um2" "$summary"
  cat "$summary"
done

echo "synth: cells of each build"
cat "$cell_table"

# Judge the slack after repair
if [[ " $builds " != *" default "* ]]; then
  echo "synth: no timing, because the default build was not among SYNTH_BUILDS"
  exit 0
fi
wns=$(awk '/^wns/ {value = $2} END {print value}' "$out/summary_${design}_lanes$lanes.txt")
if awk -v wns="$wns" 'BEGIN {exit !(wns < 0)}'; then
  echo "FAIL synth $design LANES=$lanes: WNS $wns ps at WC" | tee -a "$result_file"
  exit 1
fi
echo "PASS synth $design LANES=$lanes: timing met at WC" | tee -a "$result_file"
