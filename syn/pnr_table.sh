#!/usr/bin/env bash
# Write one line per laid-out block from its timing summary and verdict
set -u
[ $# -gt 0 ] || set -- build/pnr
repo=$(cd "$(dirname "$0")/.." && pwd)

# Blocks of the default list with their layout groups
if ! listing=$(env -u PNR_GROUP -u PNR_BLOCKS PNR_DRY_RUN=1 "$repo/syn/run_pnr.sh" "$1"); then
  echo "$listing"
  echo "FAIL pnr table: the default block list could not be read from syn/run_pnr.sh"
  exit 1
fi
declare -A group_of seen
default_blocks=
while read -r _ kind block _ group _; do
  [ "$kind" = block ] || continue
  default_blocks="$default_blocks $block"
  group_of[$block]=$group
done <<<"$listing"
[ -n "$default_blocks" ] || {
  echo "FAIL pnr table: no block in the dry run of syn/run_pnr.sh"
  exit 1
}

printf '%-22s %8s %10s %6s %9s %11s %9s %11s %8s %8s %6s %-8s %s\n' block cells area_um2 util \
  wns_wc tns_wc wns_bc tns_bc hold_wc hold_bc drc verdict commit
status=0
for out in "$@"; do
  if [ ! -d "$out" ]; then
    echo "FAIL pnr table: no folder $out"
    status=1
    continue
  fi
  result=$out/result.txt
  for work in "$out"/*/; do
    block=$(basename "$work")
    [ -f "$work/sources.txt" ] || continue
    seen[$block]=1
    summary=$work/summary.txt
    verdict=$(grep -E "^(PASS|FAIL) pnr $block(:| *$)" "$result" 2>/dev/null | tail -1 | cut -d' ' -f1)
    if [ ! -s "$summary" ]; then
      stage=$(ls -t "$work/logs/asap7/$block/base" 2>/dev/null | head -1)
      printf '%-22s %s\n' "$block" "no summary, ${verdict:-running or stopped}, latest log ${stage:-none}"
      continue
    fi
    awk -v block="$block" -v verdict="${verdict:-none}" '
      /^cells / {cells = $2}
      /^cell area/ {cell_area = $3}
      /^macro area/ {macro_area = $3}
      /^utilization/ {util = $2}
      /^setup WC/ {wns_wc = $3; tns_wc = $6}
      /^setup BC/ {wns_bc = $3; tns_bc = $6}
      /^hold WC/ {hold_wc = $3}
      /^hold BC/ {hold_bc = $3}
      /^drc violations/ {drc = $3}
      /^commit/ {commit = $2}
      END {
        if (cells == "" || wns_wc == "" || wns_bc == "" || hold_wc == "" || hold_bc == "" || drc == "") {
          printf "%-22s summary incomplete\n", block
          exit 1
        }
        printf "%-22s %8s %10.0f %5s%% %9s %11s %9s %11s %8s %8s %6s %-8s %s\n", block, cells,
          cell_area + macro_area, util, wns_wc, tns_wc, wns_bc, tns_bc, hold_wc, hold_bc, drc, verdict,
          (commit == "" ? "unrecorded" : commit)
      }' "$summary" || status=1
  done
done

# Blocks of the default list without a folder in any build folder given
for block in $default_blocks; do
  [ -n "${seen[$block]:-}" ] || printf '%-22s not run (group %s)\n' "$block" "${group_of[$block]}"
done
exit $status
