#!/usr/bin/env bash
# Place and route blocks through detailed routing and time them at both corners
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
flow_name=pnr
design=all
result_file=$out/result.txt
: >"$result_file"
source "$repo/syn/flow_common.sh"

# Blocks as name:LANES, the core at a reduced width
default_blocks="crn_dec_core:32 crn_ctrl crn_dma_rd crn_dma_wr crn_code_table crn_code_store
  crn_ingress crn_dispatch crn_rob"
blocks=${PNR_BLOCKS:-$default_blocks}
timeout_hours=${PNR_TIMEOUT_HOURS:-4}

check_tools
passed=0
failed=0

for block in $blocks; do
  design=${block%%:*}
  lanes=${block#*:}
  [ "$lanes" = "$block" ] && lanes=256
  top_params="LANES $lanes"
  work=$out/${design}_lanes$lanes
  mkdir -p "$work"

  filelist=$(pick_filelist "$design")
  sources=$work/sources.txt
  (resolve_sources "$filelist" "$sources") || {
    failed=$((failed + 1))
    continue
  }
  flow_command "$work" "$sources"

  # Run the flow through detailed routing
  echo "pnr: $design LANES=$lanes, log $work/flow.log"
  start=$(date +%s)
  timeout "${timeout_hours}h" "${flow[@]}" route >"$work/flow.log" 2>&1 &
  flow_pid=$!
  while kill -0 "$flow_pid" 2>/dev/null; do
    sleep 60
    stage=$(ls -t "$work/logs/asap7/${design}_lanes$lanes/base" 2>/dev/null | head -1)
    echo "pnr: $design running $(($(date +%s) - start)) s, latest log ${stage:-none}"
  done
  wait "$flow_pid"
  status=$?
  if [ "$status" -ne 0 ]; then
    tail -20 "$work/flow.log"
    echo "FAIL pnr $design LANES=$lanes: flow stopped with status $status" | tee -a "$result_file"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $design routed in $(($(date +%s) - start)) s"

  # Extract and time both corners
  summary=$work/summary.txt
  if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/pnr_timing.tcl" \
    CRN_SUMMARY="$summary" >"$work/timing.log" 2>&1; then
    tail -20 "$work/timing.log"
    echo "FAIL pnr $design LANES=$lanes: timing script failed" | tee -a "$result_file"
    failed=$((failed + 1))
    continue
  fi

  # Count router violations
  drc_report=$work/reports/asap7/${design}_lanes$lanes/base/5_route_drc.rpt
  if [ -f "$drc_report" ]; then
    drc=$(grep -c "violation type" "$drc_report")
  else
    drc=unknown
  fi
  echo "drc violations $drc" >>"$summary"
  cat "$summary"

  # Judge the block
  verdict=$(awk -v drc="$drc" '
    /^setup|^hold/ && $3 < 0 {bad = bad " " $1 " " $2 " slack " $3}
    /^unrouted nets/ && $3 > 0 {bad = bad " unrouted " $3}
    END {
      if (drc != "0") bad = bad " drc " drc
      print bad
    }' "$summary")
  if [ -z "$verdict" ]; then
    echo "PASS pnr $design LANES=$lanes" | tee -a "$result_file"
    passed=$((passed + 1))
  else
    echo "FAIL pnr $design LANES=$lanes:$verdict" | tee -a "$result_file"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed" | tee -a "$result_file"
[ "$failed" -eq 0 ]
