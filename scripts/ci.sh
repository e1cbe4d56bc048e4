#!/usr/bin/env bash
# Run lint, test, elab, formal and the mutants side by side, then coverage, and close with one result line
set -u
build=${1:-build}
seed=${2:-1}
mkdir -p "$build/results"
rm -f "$build"/results/*.txt "$build"/results/*.time
start=$SECONDS

# Share one compiler cache between the top-level builds of make test and the
# mutant rows' top-level builds, and hold those rows until the test builds
# are done
export CRN_CCACHE_DIR
CRN_CCACHE_DIR=$(cd "$build" && pwd)/ccache
export MUTANT_TOP_GATE
MUTANT_TOP_GATE=$(cd "$build" && pwd)/top_builds_done
rm -f "$MUTANT_TOP_GATE"

# Run one step into its log, with its wall and CPU time beside it
timed() {
  local step=$1
  shift
  local TIMEFORMAT="%R %U %S"
  { time "$@" >"$build/results/$step.log" 2>&1; } 2>"$build/results/$step.time"
}

# Start lint and the mutants at a lower priority, so that the top-level
# testbench build, its tests, the elaboration and the proofs keep the cores
# they wait on
echo "ci: lint, elab, formal and mutants in the background"
timed lint nice -n 5 scripts/lint.sh "$build" &
lint_pid=$!
timed elab scripts/elab.sh "$build" &
elab_pid=$!
timed formal dv/formal/run.sh "$build/formal" &
formal_pid=$!
timed mutants nice -n 10 scripts/mutants.sh --ci "$build/mutants" &
mutants_pid=$!

echo "ci: test"
TIMEFORMAT="%R %U %S"
{ time CRN_BUILDS_DONE=$MUTANT_TOP_GATE scripts/run_tests.sh "$build" "$seed" 2>&1; } 2>"$build/results/test.time"
# Open the gate in case the test step ended without opening it
touch "$MUTANT_TOP_GATE"

# Merge and judge the coverage data that the tests left
echo "ci: coverage"
timed coverage scripts/coverage.sh "$build"
grep -v '^PASS cover' "$build/results/coverage.log"
if [ ! -s "$build/results/coverage.txt" ]; then
  echo "FAIL coverage: no result line, see $build/results/coverage.log"
  echo "0 passed, 1 failed" >"$build/results/coverage.txt"
fi

# Show the background checks once they end
for step in lint elab formal mutants; do
  pid_name=${step}_pid
  wait "${!pid_name}"
  echo "ci: $step"
  grep -E '^(PASS|FAIL|WAIVED|----|mutants:)|^[0-9]+ passed, [0-9]+ failed' "$build/results/$step.log"
  if [ ! -s "$build/results/$step.txt" ]; then
    grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/results/$step.log" | tail -1 >"$build/results/$step.txt"
  fi
  if [ ! -s "$build/results/$step.txt" ]; then
    echo "FAIL $step: no result line, see $build/results/$step.log"
    echo "0 passed, 1 failed" >"$build/results/$step.txt"
  fi
done

# Report each step's wall and CPU time
total_cpu=0
for step in test coverage lint elab formal mutants; do
  read -r wall user sys 2>/dev/null <"$build/results/$step.time" || {
    echo "ci: $step: no time recorded"
    continue
  }
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')
  total_cpu=$((total_cpu + cpu))
  printf 'ci: %-8s wall %5.0f s, CPU %5d s (%.1f min)\n' "$step" "$wall" "$cpu" "$(awk -v c="$cpu" 'BEGIN { print c / 60 }')"
done
echo "ci: done in $((SECONDS - start)) s, CPU of the steps $total_cpu s ($((total_cpu / 60)) min)"
scripts/summary.sh "$build/results"
