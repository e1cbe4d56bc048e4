#!/usr/bin/env bash
# Run lint, test, elab, formal and the mutants side by side, then coverage, and close with one result line
set -u
build=${1:-build}
seed=${2:-1}
mkdir -p "$build/results"
rm -f "$build"/results/*.txt "$build"/results/*.time
start=$SECONDS
if [ ! -x /usr/bin/time ]; then
  echo "FAIL ci: /usr/bin/time is missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# Share one compiler cache between the top-level builds of make test and the
# mutant rows' top-level builds, and hold those rows until the test builds
# are done
export CRN_CCACHE_DIR
CRN_CCACHE_DIR=$(cd "$build" && pwd)/ccache
export MUTANT_TOP_GATE
MUTANT_TOP_GATE=$(cd "$build" && pwd)/top_builds_done
rm -f "$MUTANT_TOP_GATE"

# Run one step into its log, with its wall time, CPU time and the peak
# memory of its largest process beside it
timed() {
  local step=$1
  shift
  /usr/bin/time -o "$build/results/$step.time" -f '%e %U %S %M' "$@" >"$build/results/$step.log" 2>&1
}

# Start the proofs first, because they run one after another on one core,
# the longest single-threaded chain of the run. Lint and the mutants run at
# a lower priority, so that the top-level testbench build, its tests, the
# elaboration and the proofs keep the cores they wait on.
cores=$(nproc 2>/dev/null || echo 2)
echo "ci: formal, elab, lint and mutants in the background on $cores cores"
timed formal dv/formal/run.sh "$build/formal" &
formal_pid=$!
timed elab scripts/elab.sh "$build" &
elab_pid=$!
timed lint nice -n 5 scripts/lint.sh "$build" &
lint_pid=$!
timed mutants nice -n 10 scripts/mutants.sh --ci "$build/mutants" &
mutants_pid=$!

echo "ci: test"
/usr/bin/time -o "$build/results/test.time" -f '%e %U %S %M' \
  env CRN_BUILDS_DONE="$MUTANT_TOP_GATE" scripts/run_tests.sh "$build" "$seed" 2>&1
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

# Report each step's wall and CPU time and its largest process, then the
# CPU time of the whole run. The shell's own count covers every process it
# waited for, and it is written to a file because a subshell counts none.
total_cpu=0
for step in test coverage lint elab formal mutants; do
  # A failed command adds a line above the figures
  read -r wall user sys peak 2>/dev/null < <(tail -1 "$build/results/$step.time" 2>/dev/null) || true
  if [ -z "${peak:-}" ]; then
    echo "ci: $step: no time recorded"
    continue
  fi
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')
  total_cpu=$((total_cpu + cpu))
  printf 'ci: %-8s wall %5.0f s, CPU %5d s (%.1f min), largest process %.1f GB\n' "$step" "$wall" "$cpu" \
    "$(awk -v c="$cpu" 'BEGIN { print c / 60 }')" "$(awk -v k="$peak" 'BEGIN { print k / 1048576 }')"
  peak=""
done
times >"$build/results/ci.times"
run_cpu=$(tail -1 "$build/results/ci.times" | awk '{
  total = 0
  for (i = 1; i <= 2; i++) {
    split($i, part, "m")
    sub("s", "", part[2])
    total += part[1] * 60 + part[2]
  }
  printf "%.0f", total
}')
echo "ci: done in $((SECONDS - start)) s on $cores cores, CPU of the steps $total_cpu s ($((total_cpu / 60)) min), of the whole run $run_cpu s ($((run_cpu / 60)) min)"
scripts/summary.sh "$build/results"
