#!/usr/bin/env bash
# Top-level soak runs on more seeds
#
# Usage: scripts/soak.sh [SEED...]    default seeds 2 and 3
#
# Runs the long top-level tests of the soak list on every seed, two at a time,
# outside CI. Each run keeps its log in build/top/logs as dv/top/run.sh writes it.

set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
SOAK_TESTS="uc3_flips random_traffic"
SEEDS=${*:-2 3}
JOBS=${CRN_TEST_JOBS:-2}
RESULTS=$(mktemp -d)

# Build every testbench the soak tests use before the runs start, so that two
# runs never build the same one at once
for build in $(awk -v tests=" $SOAK_TESTS " '!/^#/ && NF && index(tests, " " $1 " ") {print (NF > 1 ? $2 : "default")}' "$ROOT/dv/top/tests.txt" | sort -u); do
  "$ROOT/dv/top/run.sh" build "$build" || exit 1
done

run_soak() {
  local test=$1 seed=$2 start=$SECONDS
  if "$ROOT/dv/top/run.sh" "$test" "$seed" >/dev/null 2>&1; then
    echo "PASS $test seed $seed ($((SECONDS - start)) s)" >"$RESULTS/${test}_$seed"
  else
    echo "FAIL $test seed $seed ($((SECONDS - start)) s, see build/top/logs/${test}_s$seed.log)" \
      >"$RESULTS/${test}_$seed"
  fi
  cat "$RESULTS/${test}_$seed"
}

for seed in $SEEDS; do
  for test in $SOAK_TESTS; do
    while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
      wait -n
    done
    echo "soak: start $test seed $seed"
    run_soak "$test" "$seed" &
  done
done
wait

# Tally
failed=0
echo "soak: results"
for seed in $SEEDS; do
  for test in $SOAK_TESTS; do
    line=$(cat "$RESULTS/${test}_$seed" 2>/dev/null || echo "FAIL $test seed $seed (no result)")
    echo "  $line"
    case "$line" in PASS*) ;; *) failed=$((failed + 1)) ;; esac
  done
done
rm -rf "$RESULTS"
echo "soak: $failed runs failed"
[ $failed -eq 0 ]
