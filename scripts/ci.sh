#!/usr/bin/env bash
# Run lint, test, elab and the mutants side by side and close with one result line
set -u
build=${1:-build}
seed=${2:-1}
mkdir -p "$build/results"
rm -f "$build"/results/*.txt
start=$SECONDS

# Start lint and the mutants at a lower priority, so that the top-level
# testbench build, its tests and the elaboration keep the cores they wait on
echo "ci: lint, elab and mutants in the background"
nice -n 5 scripts/lint.sh "$build" >"$build/results/lint.log" 2>&1 &
lint_pid=$!
scripts/elab.sh "$build" >"$build/results/elab.log" 2>&1 &
elab_pid=$!
nice -n 10 scripts/mutants.sh --ci "$build/mutants" >"$build/results/mutants.log" 2>&1 &
mutants_pid=$!

echo "ci: test"
scripts/run_tests.sh "$build" "$seed"

# Show the background checks once they end
for step in lint elab mutants; do
  pid_name=${step}_pid
  wait "${!pid_name}"
  echo "ci: $step"
  grep -E '^(PASS|FAIL|----|mutants:)|^[0-9]+ passed, [0-9]+ failed' "$build/results/$step.log"
  if [ ! -s "$build/results/$step.txt" ]; then
    grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/results/$step.log" | tail -1 >"$build/results/$step.txt"
  fi
  if [ ! -s "$build/results/$step.txt" ]; then
    echo "FAIL $step: no result line, see $build/results/$step.log"
    echo "0 passed, 1 failed" >"$build/results/$step.txt"
  fi
done

echo "ci: done in $((SECONDS - start)) s"
scripts/summary.sh "$build/results"
