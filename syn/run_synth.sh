#!/usr/bin/env bash
# Synthesize one block, time it at the slow corner, and count the cells of each build
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/synth}" && cd "${1:-build/synth}" && pwd)
flow_name=synth
top_design=${DESIGN:-crn_top}
design=$top_design
lanes=${LANES:-256}
path_count=${PATH_COUNT:-10}
result_file=$out/result.txt
: >"$result_file"
source "$repo/syn/flow_common.sh"

# Builds of crn_top, each with one option off by top-level parameter, and the
# blocks synthesized once and placed in the top level as timing models
if [ "$top_design" = crn_top ]; then
  builds=${SYNTH_BUILDS:-default no_encoder no_arq no_stats}
  hier_blocks=${HIER_BLOCKS-crn_dec_core crn_enc_core}
else
  builds=default
  hier_blocks=${HIER_BLOCKS:-}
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
cell_table=$out/cells.txt
: >"$cell_table"

# Synthesize the top level with its blocks as black boxes, up to its Yosys
# netlist, and drop the parameter values of the block instances. This step
# does not need the block models, so it runs beside the block synthesis.
synth_netlist() {
  local work=$1 label=$2
  mkdir -p "$work"
  # Yosys sees the blocks below as black boxes from their source, because a
  # Liberty cell cannot take the parameters of the instances. OpenROAD then
  # links the netlist against the models.
  flow_command "$work" "$sources" SYNTH_BLACKBOXES="$hier_blocks"
  netlist=$work/results/asap7/${design}_lanes$lanes/base/1_2_yosys.v
  if ! "${flow[@]}" "$netlist" >"$work/yosys.log" 2>&1; then
    tail -30 "$work/yosys.log"
    fail "synthesis of $design $label failed, see $work/yosys.log"
  fi

  # Drop the parameter values of the block instances, which OpenROAD does
  # not read, because each model stands for the block at this run's LANES
  awk -v blocks=" $hier_blocks " '
    skip && /^ *\) / {sub(/^ *\) /, ""); print indent name " " $0; skip = 0; next}
    skip {next}
    /^ *[A-Za-z_0-9]+ *#\( *$/ {
      name = $1
      if (index(blocks, " " name " ") > 0) {
        indent = substr($0, 1, index($0, name) - 1)
        skip = 1
        next
      }
    }
    {print}' "$netlist" >"$netlist.strip" && mv "$netlist.strip" "$netlist" ||
    fail "parameters of the block instances not removed from $netlist"
  if grep -qE "^\s*($(echo "$hier_blocks" | tr ' ' '|'))\s*#" "$netlist"; then
    fail "parameters of a block instance left in $netlist"
  fi
}

# Synthesize the current design into a work folder and count its cells. A
# top level whose netlist synth_netlist wrote is only read into OpenROAD.
synthesize() {
  local work=$1 label=$2
  shift 2
  mkdir -p "$work"
  echo "synth: $design $label LANES=$lanes"
  start=$(date +%s)
  flow_command "$work" "$sources" "$@"
  if ! "${flow[@]}" synth >"$work/synth.log" 2>&1; then
    tail -30 "$work/synth.log"
    fail "synthesis of $design $label failed, see $work/synth.log"
  fi
  echo "synth: $design $label done in $(($(date +%s) - start)) s"

  results=$work/results/asap7/${design}_lanes$lanes/base
  reports=$work/reports/asap7/${design}_lanes$lanes/base
  [ -f "$results/1_synth.odb" ] || fail "synthesized database of $design $label missing"
  cells=$(grep -m1 -E "cells$|Number of cells" "$reports/synth_stat.txt" | grep -oE "[0-9]+" | head -1)
  # Take the count with submodules when the netlist keeps its hierarchy
  if grep -q "=== design hierarchy ===" "$reports/synth_stat.txt"; then
    cells=$(awk -v top="$design" '/=== design hierarchy ===/ {section = 1; next}
      section && $3 == top {print $1; exit}' "$reports/synth_stat.txt")
  fi
  area=$(grep -m1 -E "Chip area" "$reports/synth_stat.txt" | grep -oE "[0-9.]+$")
  if grep -q "=== design hierarchy ===" "$reports/synth_stat.txt"; then
    area=$(grep -E "Chip area for top module" "$reports/synth_stat.txt" | tail -1 | grep -oE "[0-9.]+$")
  fi
  [ -n "$cells" ] || fail "no cell count for $design $label in $reports/synth_stat.txt"
  [ -n "$area" ] || fail "no area for $design $label in $reports/synth_stat.txt"
}

# Check that a summary holds both timing sections, each with its slack and
# at least one worst path, and take the worst slack after repair
check_summary() {
  local summary=$1 title rows value
  grep -qx "End of summary" "$summary" || fail "timing summary $summary is incomplete"
  for title in "As synthesized" "After repair_design"; do
    grep -qx "$title" "$summary" || fail "section \"$title\" missing from $summary"
    rows=$(awk -v title="$title" '
      $0 == title {section = 1; next}
      section && /^(As synthesized|After repair_design)$/ {exit}
      section && $0 == "Worst paths" {list = 1; getline; next}
      list && $0 == "" {exit}
      list {count++}
      END {print count + 0}' "$summary")
    [ "$rows" -gt 0 ] || fail "no worst paths in section \"$title\" of $summary"
  done
  value=$(awk '$0 == "After repair_design" {section = 1} section && /^wns/ {print $2; exit}' "$summary")
  [ -n "$value" ] || fail "no worst slack after repair_design in $summary"
  wns=$value
}

# Time the synthesized design, optionally writing its model
time_design() {
  local work=$1 summary=$2 model_dir=$3
  echo "synth: timing $design at WC"
  if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/synth_timing.tcl" \
    CRN_CORNER=WC CRN_SUMMARY="$summary" CRN_MODEL_DIR="$model_dir" \
    CRN_PATH_COUNT="$path_count" >"$work/timing.log" 2>&1; then
    tail -30 "$work/timing.log"
    fail "timing of $design failed, see $work/timing.log"
  fi
  if grep -q "^Error\|^\[ERROR" "$work/timing.log"; then
    fail "timing of $design reported errors, see $work/timing.log"
  fi
  [ -s "$summary" ] || fail "no timing summary written for $design"
  check_summary "$summary"
  sed -i "3a cells         ${cells}\narea          ${area} um2" "$summary"
  cat "$summary"
}

# Run a step in the background, its output in a log of its own. Each step
# is a subshell, so it hands its figures back through files.
declare -A job_pid job_log
trap 'kill $(jobs -p) 2>/dev/null' EXIT
run_job() {
  local name=$1
  shift
  job_log[$name]=$out/job_$name.log
  ( "$@" ) >"${job_log[$name]}" 2>&1 &
  job_pid[$name]=$!
  echo "synth: started $name (log ${job_log[$name]})"
}

# Wait for a step, print its log, and stop when it failed
wait_job() {
  local name=$1 status=0
  wait "${job_pid[$name]}" || status=$?
  echo "---- $name"
  cat "${job_log[$name]}"
  [ "$status" -eq 0 ] || fail "step $name failed with status $status, see ${job_log[$name]}"
}

# One block below the top level: synthesize and time it once at full size,
# and write its model, its cells and its area
block_job() {
  local block=$1
  design=$block
  top_params=
  takes_lanes "$block" && top_params="LANES $lanes"
  sources=$out/sources_$block.txt
  resolve_sources "$(pick_filelist "$block")" "$sources"
  synthesize "$out/$block" block
  echo "$cells $area" >"$out/figures_$block.txt"

  # Time the block and write its model, unless a model of this netlist exists
  if [ -s "$model_dir/$block.lib" ] && [ "$model_dir/$block.lib" -nt "$results/1_synth.odb" ] &&
    grep -qx "End of summary" "$out/summary_${block}_lanes$lanes.txt" 2>/dev/null; then
    echo "synth: $block model is newer than its netlist and is reused"
  else
    time_design "$out/$block" "$out/summary_${block}_lanes$lanes.txt" "$model_dir"
  fi
  [ -s "$model_dir/$block.lib" ] && [ -s "$model_dir/$block.lef" ] ||
    fail "timing model of $block not written"
}

# The top-level parameters and work folder of a build
top_setup() {
  local build=$1
  design=$top_design
  sources=$out/sources_$design.txt
  top_params="$(build_params "$build") ${SYNTH_PARAMS:-}"
  takes_lanes "$design" && top_params="LANES $lanes $top_params"
  work=$out/$build
  [ "$build" = default ] && [ -z "$hier_blocks" ] && work=$out
  return 0
}

# The Yosys step of one build of the top level
netlist_job() {
  local build=$1
  top_setup "$build"
  start=$(date +%s)
  synth_netlist "$work" "$build"
  echo "synth: $design $build netlist done in $(($(date +%s) - start)) s"
}

# The rest of one build: read it into OpenROAD against the block models,
# add the cells and area of every block instance, and time the default build
top_job() {
  local build=$1 block count figures
  top_setup "$build"

  # Mark the Yosys results newer than the block models written after them,
  # or the flow would run Yosys again without the black boxes
  if [ -n "$hier_blocks" ]; then
    touch -d "@$(date +%s)" "$work/results/asap7/${design}_lanes$lanes/base/"* ||
      fail "Yosys results of $build missing"
  fi
  synthesize "$work" "$build" CRN_BLOCK_LIBS="$block_libs" CRN_BLOCK_LEFS="$block_lefs"
  total_cells=$cells
  total_area=$area
  parts="top level $cells cells"
  netlist=$results/1_2_yosys.v
  [ -f "$netlist" ] || fail "netlist of $build missing"
  for block in $hier_blocks; do
    read -r -a figures <"$out/figures_$block.txt" || fail "no figures of $block"
    count=$(grep -cE "^\s*$block\s" "$netlist")
    total_cells=$((total_cells - count + count * figures[0]))
    total_area=$(awk -v a="$total_area" -v n="$count" -v b="${figures[1]}" \
      'BEGIN {printf "%.1f", a + n * b}')
    parts="$parts, $count x $block"
  done
  printf '%-12s %10s cells %14s um2  (%s)\n' "$build" "$total_cells" "$total_area" "$parts" \
    >"$out/cells_$build.txt"
  cat "$out/cells_$build.txt"

  # Time the default build only, the others differ by a unit left out
  [ "$build" = default ] || return 0
  cells=$total_cells
  area=$total_area
  time_design "$work" "$out/summary_${design}_lanes$lanes.txt" ""
}

model_dir=$out/models
mkdir -p "$model_dir"
block_libs=
block_lefs=
for block in $hier_blocks; do
  block_libs="$block_libs $model_dir/$block.lib"
  block_lefs="$block_lefs $model_dir/$block.lef"
done
design=$top_design
resolve_sources "$(pick_filelist "$design")" "$out/sources_$design.txt"
run_start=$(date +%s)

# The blocks and the Yosys step of every build run side by side, then each
# build is read against the block models, again side by side
for block in $hier_blocks; do
  run_job "block_$block" block_job "$block"
done
if [ -n "$hier_blocks" ]; then
  for build in $builds; do
    run_job "netlist_$build" netlist_job "$build"
  done
fi
for block in $hier_blocks; do
  wait_job "block_$block"
  design=$block
  check_summary "$out/summary_${block}_lanes$lanes.txt"
  if awk -v wns="$wns" 'BEGIN {exit !(wns < 0)}'; then
    echo "FAIL synth $block LANES=$lanes: WNS $wns ps at WC" | tee -a "$result_file"
  fi
done
if [ -n "$hier_blocks" ]; then
  for build in $builds; do
    wait_job "netlist_$build"
  done
fi
design=$top_design
for build in $builds; do
  run_job "top_$build" top_job "$build"
done
for build in $builds; do
  wait_job "top_$build"
  cat "$out/cells_$build.txt" >>"$cell_table"
done
echo "synth: all steps done in $(($(date +%s) - run_start)) s"

echo "synth: cells of each build"
cat "$cell_table"

# Judge the slack after repair
if [[ " $builds " != *" default "* ]]; then
  echo "synth: no timing, because the default build was not among SYNTH_BUILDS"
  exit 0
fi
check_summary "$out/summary_${design}_lanes$lanes.txt"
if grep -q "^FAIL" "$result_file"; then
  echo "FAIL synth $design LANES=$lanes: a block below the top level fails timing" | tee -a "$result_file"
  exit 1
fi
if awk -v wns="$wns" 'BEGIN {exit !(wns < 0)}'; then
  echo "FAIL synth $design LANES=$lanes: WNS $wns ps at WC" | tee -a "$result_file"
  exit 1
fi
echo "PASS synth $design LANES=$lanes: timing met at WC" | tee -a "$result_file"
