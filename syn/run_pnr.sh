#!/usr/bin/env bash
# Place and route blocks through detailed routing and time them at both corners
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out_arg=${1:-build/pnr}
flow_name=pnr
design=all
dry_run=${PNR_DRY_RUN:-0}
result_file=
source "$repo/syn/flow_common.sh"

# Blocks as module or module:LANES, the cores at a reduced width
default_blocks="crn_ctrl crn_stats crn_dma_rd crn_dma_wr crn_code_store crn_code_table
  crn_ingress crn_arq_combine crn_dispatch crn_unload crn_rob
  crn_enc_in crn_enc_table crn_enc_out crn_enc_core:32 crn_dec_core:32"
blocks=${PNR_BLOCKS:-$default_blocks}
unit_blocks=${PNR_UNITS-crn_ctrl crn_unload crn_dispatch}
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
    crn_dispatch) echo "crn_disp_admit crn_mem_src crn_disp_copy crn_load_bus crn_disp_bufs crn_disp_cores crn_disp_records" ;;
    *) echo "$1" ;;
  esac
}

# Parameters of a unit that differ from its defaults, as crn_top sets them
block_params() {
  case "$1" in
    crn_fault_log) echo "NUM_SOURCES 10 LOST_W 4" ;;
    crn_rob) echo "CREATORS 3 FILLERS 4 RX_FILLERS 7" ;;
    crn_dispatch) echo "ARQ_PRESENT 1" ;;
    crn_disp_admit) echo "ARQ_PRESENT 1" ;;
    *) echo "" ;;
  esac
}

# Layout groups in the order they are run, each sized for one flow slot of
# about three hours on the whole machine. An entry is a block of the default
# list or one of its units, or parent/unit for a unit of a block that may be
# laid out whole, which counts only while the parent is laid out unit by unit.
# A block laid out unit by unit stands for those of its units that no group
# names on their own.
layout_groups="regs rob ingress ctrl enc_in stats dma_rd code_table enc_core enc_table
  unload_pack unload dec_core dispatch dispatch_table"
group_entries() {
  case "$1" in
    regs) echo "crn_regs crn_irq crn_arq_combine" ;;
    rob) echo "crn_rob crn_dma_wr" ;;
    ingress) echo "crn_ingress crn_code_store" ;;
    ctrl) echo "crn_ring_mgr crn_cq crn_fault_log" ;;
    enc_in) echo "crn_enc_in" ;;
    stats) echo "crn_stats" ;;
    dma_rd) echo "crn_dma_rd" ;;
    code_table) echo "crn_code_table" ;;
    enc_core) echo "crn_enc_core:32" ;;
    enc_table) echo "crn_enc_table" ;;
    unload_pack) echo "crn_unload/crn_unload_pack crn_enc_out" ;;
    unload) echo "crn_unload" ;;
    dec_core) echo "crn_dec_core:32" ;;
    dispatch) echo "crn_dispatch" ;;
    dispatch_table) echo "crn_dispatch/crn_disp_bufs crn_dispatch/crn_disp_copy" ;;
    *) return 1 ;;
  esac
}

# Replace every block of PNR_UNITS by its units
expand_blocks() {
  local block suffix unit
  expanded=
  for block in "$@"; do
    if [[ " $unit_blocks " == *" ${block%%:*} "* ]]; then
      suffix=${block#"${block%%:*}"}
      for unit in $(block_units "${block%%:*}"); do
        expanded="$expanded $unit$suffix"
      done
    else
      expanded="$expanded $block"
    fi
  done
}

# Whether a word is in a list
in_list() {
  [[ " $(echo $2) " == *" $1 "* ]]
}

# Blocks of one group, into members
group_members() {
  local group=$1 entries entry parent unit
  entries=$(group_entries "$group") || fail "unknown layout group '$group' (groups: $(echo $layout_groups))"
  members=
  for entry in $entries; do
    parent=${entry%%/*}
    if [ "$parent" != "$entry" ]; then
      unit=${entry#*/}
      in_list "$parent" "$default_blocks" ||
        fail "group $group names $entry, whose parent is not a block of the default list"
      if in_list "$parent" "$unit_blocks"; then
        in_list "$unit" "$(block_units "$parent")" ||
          fail "group $group names $entry, but $unit is not a unit of $parent"
        members="$members $unit"
      fi
    elif in_list "$entry" "$default_expanded"; then
      members="$members $entry"
    elif in_list "$entry" "$default_blocks" && in_list "${entry%%:*}" "$unit_blocks"; then
      expand_blocks "$entry"
      for unit in $expanded; do
        in_list "$unit" "$named_entries" || members="$members $unit"
      done
    else
      fail "group $group names $entry, which is neither a block of the default list nor one of its units"
    fi
  done
}

# Check that every block of the default list is in exactly one group
check_groups() {
  local group block member count all=
  group_of=()
  for group in $layout_groups; do
    group_members "$group"
    all="$all $members"
    for member in $members; do
      group_of[$member]=$group
    done
  done
  for block in $default_expanded; do
    count=0
    for member in $all; do
      [ "$member" = "$block" ] && count=$((count + 1))
    done
    [ "$count" -eq 1 ] || fail "block $block of the default list is in $count layout groups"
  done
}

declare -A group_of
expand_blocks $default_blocks
default_expanded=$expanded
named_entries=
for group in $layout_groups; do
  for entry in $(group_entries "$group"); do
    named_entries="$named_entries ${entry#*/}"
  done
done

# Pick the blocks of a group, of PNR_BLOCKS or of the default list
if [ -n "${PNR_GROUP+set}" ]; then
  [ -z "${PNR_BLOCKS:-}" ] || fail "PNR_GROUP and PNR_BLOCKS are both set"
  [ -n "$PNR_GROUP" ] || fail "PNR_GROUP is empty (groups: $(echo $layout_groups))"
  check_groups
  group_members "$PNR_GROUP"
  [ -n "$members" ] || fail "layout group $PNR_GROUP holds no block with PNR_UNITS='$unit_blocks'"
  blocks=$members
else
  [ "$dry_run" = 0 ] || check_groups
  expand_blocks $blocks
  blocks=$expanded
fi

# Parameters of a block as module or module:LANES
block_setup() {
  local block=$1
  design=${block%%:*}
  lanes=${block#*:}
  if [ "$lanes" = "$block" ]; then
    lanes=
    top_params=$(block_params "$design")
    nickname=$design
  else
    top_params="LANES $lanes"
    [ -z "$(block_params "$design")" ] || top_params="$top_params $(block_params "$design")"
    nickname=${design}_lanes$lanes
  fi
}

# Print the blocks with their settings and stop
if [ "$dry_run" != 0 ]; then
  out=$(realpath -m "$out_arg")
  echo "pnr: dry run of ${PNR_GROUP:+group $PNR_GROUP, }$(echo $blocks | wc -w) blocks, build folder $out"
  sources=$(mktemp)
  trap 'rm -f "$sources"' EXIT
  for block in $blocks; do
    block_setup "$block"
    (resolve_sources "$(pick_filelist "$design")" "$sources") || exit 1
    printf 'pnr: block %-20s group %-10s design %-16s lanes %-7s params "%s" settings "%s" sources %s\n' \
      "$nickname" "${group_of[$block]:-none}" "$design" "${lanes:-default}" "$(echo $top_params)" \
      "$(block_settings "$design")" "$(wc -l <"$sources")"
  done
  echo "pnr: dry run only, nothing laid out"
  exit 0
fi

out=$(mkdir -p "$out_arg" && cd "$out_arg" && pwd)
result_file=$out/result.txt
touch "$result_file"

# Replace the verdict of one block in result.txt, keeping those of the others
record_result() {
  local block=$1 line=$2
  echo "$line"
  (
    flock 9
    awk -v block="$block" '!(($1 == "PASS" || $1 == "FAIL") && $2 == "pnr" &&
      ($3 == block || $3 == block ":"))' "$result_file" >"$result_file.new" &&
      echo "$line" >>"$result_file.new" && mv "$result_file.new" "$result_file"
  ) 9>"$out/result.lock"
}

# The commit laid out, marked when the RTL or the flow files differ from it
commit=$(git -C "$repo" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$repo" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  commit="$commit+changes"
fi

check_tools
passed=0
failed=0

# Drop a setup failure of an earlier run, which the checks above have passed
(
  flock 9
  awk '!($1 == "FAIL" && $2 == "pnr" && $3 == "all:")' "$result_file" >"$result_file.new" &&
    mv "$result_file.new" "$result_file"
) 9>"$out/result.lock"

for block in $blocks; do
  block_setup "$block"
  work=$out/$nickname
  mkdir -p "$work"
  rm -f "$work/summary.txt"

  filelist=$(pick_filelist "$design")
  sources=$work/sources.txt
  (result_file= && resolve_sources "$filelist" "$sources") || {
    record_result "$nickname" "FAIL pnr $nickname: sources of $filelist not resolved"
    failed=$((failed + 1))
    continue
  }
  read -r -a settings <<<"$(block_settings "$design")"
  flow_command "$work" "$sources" "${settings[@]}"

  # Run the flow through detailed routing
  echo "pnr: $nickname${settings[*]:+ settings ${settings[*]}}${top_params:+ parameters $top_params}," \
    "log $work/flow.log"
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
    record_result "$nickname" "FAIL pnr $nickname: flow stopped with status $status"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $nickname routed in $(($(date +%s) - start)) s"

  # Extract and time both corners
  summary=$work/summary.txt
  if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/pnr_timing.tcl" \
    CRN_SUMMARY="$summary" >"$work/timing.log" 2>&1; then
    tail -20 "$work/timing.log"
    record_result "$nickname" "FAIL pnr $nickname: timing script failed"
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
    record_result "$nickname" "PASS pnr $nickname"
    passed=$((passed + 1))
  else
    record_result "$nickname" "FAIL pnr $nickname:$verdict"
    failed=$((failed + 1))
  fi
done

echo "pnr: ${PNR_GROUP:+group $PNR_GROUP, }$passed passed, $failed failed"
[ "$failed" -eq 0 ]
