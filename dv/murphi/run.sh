#!/usr/bin/env bash
# Check the Murphi models with rumur, including the expected counterexamples
set -u
out=${1:-build/murphi}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL model: rumur is not installed (apt-get install rumur)"
  echo "0 passed, 1 failed"
  exit 1
fi
passed=0
failed=0

# run NAME MODEL EXPECT SED-EXPRESSIONS...
run() {
  local name=$1 model=$2 expect=$3
  shift 3
  local src=$out/$name.m
  sed "$@" "$here/$model" >"$src"
  echo "model: $name (expect $expect)"
  if ! rumur --deadlock-detection stuck "$src" --output "$out/$name.c" >"$out/$name.rumur.log" 2>&1 ||
     ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: model did not build"
    failed=$((failed + 1))
    return
  fi
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  local rc=$?
  local states
  states=$(grep -E '^\s*[0-9]+ states, ' "$out/$name.log" | tail -1 | sed 's/^\s*//')
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: over five minutes"
    failed=$((failed + 1))
  elif [ "$expect" = pass ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: no error, $states"
    passed=$((passed + 1))
  elif [ "$expect" != pass ] && grep -q "$expect" "$out/$name.log"; then
    echo "PASS $name: counterexample found as expected ($expect), $states"
    passed=$((passed + 1))
  else
    echo "FAIL $name: unexpected result, see $out/$name.log"
    grep -E "error|deadlock|failed" "$out/$name.log" | head -5
    failed=$((failed + 1))
  fi
}

run jobs_full jobs.m pass -e 's/^  ALLOW_ABORT: .*/  ALLOW_ABORT: true;/' -e 's/^  MAX_FAULTS: .*/  MAX_FAULTS: 1;/'
run jobs_no_abort jobs.m pass -e 's/^  ALLOW_ABORT: .*/  ALLOW_ABORT: false;/'
run jobs_no_abort_no_remove jobs.m pass -e 's/^  ALLOW_ABORT: .*/  ALLOW_ABORT: false;/' \
  -e 's/^  ALLOW_REMOVE: .*/  ALLOW_REMOVE: false;/'
run jobs_without_spare jobs.m deadlock -e 's/^  ALLOW_ABORT: .*/  ALLOW_ABORT: false;/' \
  -e 's/^  ALLOW_REMOVE: .*/  ALLOW_REMOVE: false;/' -e 's/^  SPARE: .*/  SPARE: 0;/'
if [ -f "$here/pipe.m" ]; then
  run pipe pipe.m pass -e 's/^--.*//'
  run pipe_without_tag pipe.m "tag:" -e 's/^--.*//' -e 's/^  USE_TAG: .*/  USE_TAG: false;/'
  run pipe_without_scoreboard pipe.m "stale column read" -e 's/^--.*//' \
    -e 's/if pending\[j\] then issue := false; endif;//'
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
