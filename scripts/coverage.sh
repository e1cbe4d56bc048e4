#!/usr/bin/env bash
# Code and cover point coverage of the test suites
#
# Usage: scripts/coverage.sh [BUILD] [SEED]
# Environment: CRN_COVERAGE_UNITS (unit suites, default all), CRN_COVERAGE_TESTS
# (top-level tests, default every test of dv/top/tests.txt, "none" for none),
# CRN_COVERAGE_JOBS (runs at a time, default 2), CRN_JOBS (build jobs),
# CRN_COVERAGE_KEEP=1 (add to the data of the previous run instead of starting afresh),
# CRN_COVERAGE_MINUTES (start no run after this many minutes, default no limit),
# CRN_COVERAGE_LANES (lanes of the top-level coverage build, default 256)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build}"
build=$(cd "${1:-build}" && pwd)
seed=${2:-1}
out=$build/coverage
jobs=${CRN_COVERAGE_JOBS:-2}
minutes=${CRN_COVERAGE_MINUTES:-0}
units=${CRN_COVERAGE_UNITS:-ram secded_code ctrl stats crc dma unload rx recovery arq enc core}
tests=${CRN_COVERAGE_TESTS:-$("$root/dv/top/run.sh" list)}
[ "$tests" = none ] && tests=""
[ "$units" = none ] && units=""
export CRN_COVERAGE=1 CRN_JOBS=${CRN_JOBS:-2}
lanes=${CRN_COVERAGE_LANES:-256}
export CRN_COVERAGE_LANES=$lanes
if [ "$lanes" = 256 ]; then
  export CRN_TOP_BUILD=$build/top_cov
else
  export CRN_TOP_BUILD=$build/top_cov_$lanes
fi
cd "$root"

# Start from empty data unless told to add to it, keep the builds
if [ "${CRN_COVERAGE_KEEP:-0}" != 1 ]; then
  rm -rf "$out/data" "$out/logs" "$CRN_TOP_BUILD/coverage"
  mkdir -p "$out"
  : >"$out/runs.txt"
fi
mkdir -p "$out/data" "$out/logs" "$out/units"
start=$SECONDS

# Command of one unit suite
unit_command() {
  local dir=$out/units/$1
  case "$1" in
    ram) echo "dv/common_tb/run.sh $dir $seed" ;;
    secded_code) echo "dv/code/run.sh $dir $seed" ;;
    ctrl) echo "dv/ctrl/run.sh $dir $seed" ;;
    stats) echo "dv/stats/run.sh $dir $seed" ;;
    crc) echo "dv/crc/run.sh $dir $seed" ;;
    dma) echo "dv/dma/run.sh $dir $seed" ;;
    unload) echo "dv/dma/run_unload.sh $dir $seed" ;;
    rx) echo "dv/rx/run.sh $dir $seed" ;;
    recovery) echo "dv/rx/run_recovery.sh $dir $seed" ;;
    arq) echo "dv/rx/run_arq.sh $dir $seed" ;;
    enc) echo "dv/enc/run.sh $dir $seed" ;;
    core) echo "dv/core/run.sh $dir $out/units/vectors $seed" ;;
    *) return 1 ;;
  esac
}

# Run one unit suite, then keep its data files
run_unit() {
  local name=$1 command began=$SECONDS verdict=PASS detail="" count
  if ! command=$(unit_command "$name"); then
    printf 'unit_%s\tFAIL\tunknown suite\n' "$name" >>"$out/runs.txt"
    echo "coverage: unknown unit suite $name"
    return
  fi
  rm -rf "$out/units/$name" "$out"/data/unit_"$name"_*.dat
  mkdir -p "$out/units/$name"
  # shellcheck disable=SC2086
  $command >"$out/logs/unit_$name.log" 2>&1 || detail="suite failed, see $out/logs/unit_$name.log"
  count=0
  while IFS= read -r file; do
    count=$((count + 1))
    cp "$file" "$out/data/unit_${name}_$count.dat"
  done < <(find "$out/units/$name" -name '*.dat' ! -name '*__verFiles.dat')
  if [ "$count" -eq 0 ]; then
    verdict=FAIL
    detail="no coverage data${detail:+, $detail}"
  fi
  printf 'unit_%s\t%s\t%s\n' "$name" "$verdict" "$detail" >>"$out/runs.txt"
  echo "coverage: unit $name done in $((SECONDS - began)) s, $count data files${detail:+, $detail}"
}

# Run one top-level test; a test that fails still counts its data
run_test() {
  local name=$1 began=$SECONDS verdict=PASS detail=""
  local data=$CRN_TOP_BUILD/coverage/${name}_s$seed.dat
  rm -f "$data" "$out/data/top_$name.dat"
  dv/top/run.sh "$name" "$seed" >"$out/logs/top_$name.log" 2>&1 || detail="test failed, see $out/logs/top_$name.log"
  if [ -s "$data" ]; then
    cp "$data" "$out/data/top_$name.dat"
  else
    verdict=FAIL
    detail="no coverage data${detail:+, $detail}"
  fi
  printf 'top_%s\t%s\t%s\n' "$name" "$verdict" "$detail" >>"$out/runs.txt"
  echo "coverage: test $name done in $((SECONDS - began)) s${detail:+, $detail}"
}

# Wait for a free slot, fail when the time budget is spent
slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  if [ "$minutes" -gt 0 ] && [ $((SECONDS - start)) -ge $((minutes * 60)) ]; then
    printf '%s\tFAIL\tnot started within %s minutes\n' "$1" "$minutes" >>"$out/runs.txt"
    echo "coverage: $1 not started, time budget of $minutes minutes spent"
    return 1
  fi
}

echo "coverage: unit suites: $units"
echo "coverage: top-level tests: ${tests:-none}, on $lanes lanes"

# Build the top-level testbenches first, one at a time
builds=$(for name in $tests; do
  awk -v t="$name" '$1 == t { print ($2 == "" ? "default" : $2) }' dv/top/tests.txt
done | sort -u)
bad=""
for name in $builds; do
  echo "coverage: building top-level testbench $name"
  dv/top/run.sh build "$name" || bad="$bad $name"
done

# Run the unit suites and the tests, a few at a time
for name in $units; do
  slot "unit_$name" || continue
  echo "coverage: start unit $name"
  run_unit "$name" &
done
for name in $tests; do
  needed=$(awk -v t="$name" '$1 == t { print ($2 == "" ? "default" : $2) }' dv/top/tests.txt)
  if [[ " $bad " == *" $needed "* ]]; then
    printf 'top_%s\tFAIL\tbuild %s failed\n' "$name" "$needed" >>"$out/runs.txt"
    continue
  fi
  slot "top_$name" || continue
  echo "coverage: start test $name"
  run_test "$name" &
done
wait

# Merge every data file
files=("$out"/data/*.dat)
if [ ! -e "${files[0]}" ]; then
  echo "coverage: FAIL no coverage data at all"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "coverage: merging ${#files[@]} data files"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/logs/merge.log" 2>&1; then
  cat "$out/logs/merge.log"
  echo "coverage: FAIL merge"
  echo "0 passed, 1 failed"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >"$out/logs/annotate.log" 2>&1

# Report per unit against the target
times >"$out/logs/times.txt"
cpu=$(tail -1 "$out/logs/times.txt")
echo "coverage: runs took $((SECONDS - start)) s, CPU of the runs (user, system) $cpu"
python3 scripts/coverage_report.py "$out/merged.dat" --root "$root" \
  --exclusions dv/coverage/exclusions.txt --runs "$out/runs.txt" --table "$out/table.rst" |
  tee "$out/report.txt"
status=${PIPESTATUS[0]}
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$out/report.txt"; then
  echo "coverage: FAIL no result line from the report"
  echo "0 passed, 1 failed"
  exit 1
fi
exit "$status"
