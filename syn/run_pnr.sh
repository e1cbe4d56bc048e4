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

# Blocks as module or module:LANES, the cores at a reduced width
default_blocks="crn_ctrl crn_stats crn_dma_rd crn_dma_wr crn_code_store crn_code_table
  crn_ingress crn_arq_combine crn_dispatch crn_unload crn_rob
  crn_enc_in crn_enc_table crn_enc_out crn_enc_core:32 crn_dec_core:32"
blocks=${PNR_BLOCKS:-$default_blocks}
unit_blocks=${PNR_UNITS-crn_ctrl crn_unload}
timeout_hours=${PNR_TIMEOUT_HOURS:-4}

# Floorplan settings of a block that differ from the configuration
block_settings() {
  case "$1" in
    *) echo "" ;;
  esac
}

# Units of a block laid out one by one instead of the whole block
block_units() {
  case "$1" in
    crn_ctrl) echo "crn_regs crn_ring_mgr crn_cq crn_irq crn_fault_log" ;;
    crn_unload) echo "crn_unload_ctrl crn_unload_pack crn_crc32 crn_unload_queue" ;;
    *) echo "$1" ;;
  esac
}

# Parameters of a unit that differ from its defaults, as crn_top sets them
block_params() {
  case "$1" in
    crn_fault_log) echo "NUM_SOURCES 10 LOST_W 4" ;;
    *) echo "" ;;
  esac
}

# Replace every block of PNR_UNITS by its units
expanded=
for block in $blocks; do
  if [[ " $unit_blocks " == *" ${block%%:*} "* ]]; then
    suffix=${block#"${block%%:*}"}
    for unit in $(block_units "${block%%:*}"); do
      expanded="$expanded $unit$suffix"
    done
  else
    expanded="$expanded $block"
  fi
done
blocks=$expanded

# The commit laid out, marked when the RTL or the flow files differ from it
commit=$(git -C "$repo" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$repo" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  commit="$commit+changes"
fi

check_tools
passed=0
failed=0

for block in $blocks; do
  design=${block%%:*}
  lanes=${block#*:}
  if [ "$lanes" = "$block" ]; then
    lanes=
    top_params=$(block_params "$design")
    nickname=$design
  else
    top_params="LANES $lanes $(block_params "$design")"
    nickname=${design}_lanes$lanes
  fi
  work=$out/$nickname
  mkdir -p "$work"

  filelist=$(pick_filelist "$design")
  sources=$work/sources.txt
  (resolve_sources "$filelist" "$sources") || {
    failed=$((failed + 1))
    continue
  }
  read -r -a settings <<<"$(block_settings "$design")"
  flow_command "$work" "$sources" "${settings[@]}"

  # Run the flow through detailed routing
  echo "pnr: $nickname ${settings[*]}, log $work/flow.log"
  start=$(date +%s)
  timeout "${timeout_hours}h" "${flow[@]}" route >"$work/flow.log" 2>&1 &
  flow_pid=$!
  while kill -0 "$flow_pid" 2>/dev/null; do
    sleep 60
    stage=$(ls -t "$work/logs/asap7/$nickname/base" 2>/dev/null | head -1)
    echo "pnr: $nickname running $(($(date +%s) - start)) s, latest log ${stage:-none}"
  done
  wait "$flow_pid"
  status=$?
  if [ "$status" -ne 0 ]; then
    tail -20 "$work/flow.log"
    echo "FAIL pnr $nickname: flow stopped with status $status" | tee -a "$result_file"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $nickname routed in $(($(date +%s) - start)) s"

  # Extract and time both corners
  summary=$work/summary.txt
  if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/pnr_timing.tcl" \
    CRN_SUMMARY="$summary" >"$work/timing.log" 2>&1; then
    tail -20 "$work/timing.log"
    echo "FAIL pnr $nickname: timing script failed" | tee -a "$result_file"
    failed=$((failed + 1))
    continue
  fi

  # Count router violations
  drc_report=$work/reports/asap7/$nickname/base/5_route_drc.rpt
  if [ -f "$drc_report" ]; then
    drc=$(grep -c "violation type" "$drc_report")
  else
    drc=unknown
  fi
  echo "drc violations $drc" >>"$summary"
  echo "commit $commit" >>"$summary"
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
    echo "PASS pnr $nickname" | tee -a "$result_file"
    passed=$((passed + 1))
  else
    echo "FAIL pnr $nickname:$verdict" | tee -a "$result_file"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed" | tee -a "$result_file"
[ "$failed" -eq 0 ]
