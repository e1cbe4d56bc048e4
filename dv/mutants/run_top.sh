#!/usr/bin/env bash
# Top-level tests of a mutant row
# Usage: dv/mutants/run_top.sh BUILD SEED TEST...
set -u
build=$1
seed=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
passed=0
failed=0

# Run each test in the row's own top build and print its verdict. The first
# failure is enough to kill the row's mutant, so the tests after it are left.
# The build takes the options of make test's own build, coverage included,
# and drops the runner's MAKEFLAGS, so that the files the mutant leaves alone
# come from the compiler cache that make ci shares with make test.
for test in "$@"; do
  if [ "$failed" -ne 0 ]; then
    echo "top: $test not run after a failure"
    continue
  fi
  echo "top: running $test"
  env -u MAKEFLAGS CRN_TOP_BUILD="$build" CRN_JOBS="${CRN_JOBS:-2}" CRN_COVERAGE="${CRN_COVERAGE:-1}" \
    "$root/dv/top/run.sh" "$test" "$seed" >"$build/$test.out" 2>&1
  if grep -qx "$test: PASS" "$build/$test.out"; then
    echo "PASS $test"
    passed=$((passed + 1))
  elif grep -qx "$test: FAIL (build)" "$build/$test.out"; then
    grep -E '%(Error|Warning)' "$build/$test.out" | head -20
    echo "FAIL $test (build)"
    failed=$((failed + 1))
  else
    grep -m 3 -iE 'error|fail' "$build/$test.out" | sed 's/^/  /'
    echo "FAIL $test (see $build/$test.out)"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
