#!/usr/bin/env bash
# Coverage report of the last make test
#
# Usage: scripts/coverage.sh [BUILD]
# make test builds every testbench with coverage (CRN_COVERAGE=1, the default)
# and leaves one data file per run in its suite's build folder. This script
# merges the files of that run and judges every unit and cover point.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build}"
build=$(cd "${1:-build}" && pwd)
out=$build/coverage
stamp=$build/results/coverage_start
top=${CRN_TOP_BUILD:-$build/top}
suites="common_tb code ctrl stats crc dma unload rx recovery arq enc core top"
cd "$root"
start=$SECONDS

if [ ! -f "$stamp" ]; then
  echo "coverage: FAIL no coverage data, run make test with CRN_COVERAGE=1 (the default) first"
  echo "0 passed, 1 failed"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out/logs"
: >"$out/runs.txt"

# Collect the data files this run wrote, suite by suite
files=()
for suite in $suites; do
  dir=$build/$suite
  [ "$suite" = top ] && dir=$top
  mapfile -t found < <(find "$dir" -name '*.dat' ! -name '*__verFiles.dat' -newer "$stamp" 2>/dev/null | sort)
  if [ ${#found[@]} -eq 0 ]; then
    printf 'suite_%s\tFAIL\tno coverage data in %s\n' "$suite" "${dir#"$root"/}" >>"$out/runs.txt"
    echo "coverage: suite $suite left no data file"
    continue
  fi
  printf 'suite_%s\tPASS\t%s data files\n' "$suite" "${#found[@]}" >>"$out/runs.txt"
  echo "coverage: suite $suite, ${#found[@]} data files"
  files+=("${found[@]}")
done

# Check that every top-level build left data: its tests write
# coverage/TEST_sSEED.dat into the top-level folder, whichever build ran them
tests=$(sed -e 's/#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $//' dv/top/tests.txt | grep -v '^$' |
  awk '{ print ($2 == "" ? "default" : $2), $1 }')
for name in $(cut -d' ' -f1 <<<"$tests" | sort -u); do
  count=0
  for test in $(awk -v b="$name" '$1 == b { print $2 }' <<<"$tests"); do
    if [ -n "$(find "$top/coverage" -maxdepth 1 -name "${test}_s*.dat" -newer "$stamp" 2>/dev/null | head -1)" ]; then
      count=$((count + 1))
    fi
  done
  if [ "$count" -eq 0 ]; then
    printf 'top_build_%s\tFAIL\tno test of this build left a data file in %s\n' "$name" \
      "${top#"$root"/}/coverage" >>"$out/runs.txt"
    echo "coverage: top-level build $name left no data file"
  else
    printf 'top_build_%s\tPASS\t%s tests with data\n' "$name" "$count" >>"$out/runs.txt"
    echo "coverage: top-level build $name, $count tests with data"
  fi
done

if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: FAIL no coverage data at all"
  echo "0 passed, 1 failed"
  exit 1
fi

# Merge every data file, then annotate the sources
echo "coverage: merging ${#files[@]} data files"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/logs/merge.log" 2>&1; then
  cat "$out/logs/merge.log"
  echo "coverage: FAIL merge"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "coverage: annotating sources into ${out#"$root"/}/annotated"
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >"$out/logs/annotate.log" 2>&1 ||
  echo "coverage: annotation failed, see ${out#"$root"/}/logs/annotate.log"

# Judge every unit and cover point
echo "coverage: report"
python3 scripts/coverage_report.py "$out/merged.dat" --root "$root" \
  --exclusions dv/coverage/exclusions.txt --known dv/coverage/known_misses.txt \
  --runs "$out/runs.txt" --table "$out/table.rst" >"$out/report.txt"
status=$?
cat "$out/report.txt"
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$out/report.txt"; then
  echo "coverage: FAIL no result line from the report"
  echo "0 passed, 1 failed"
  exit 1
fi
times >"$out/logs/times.txt"
echo "coverage: done in $((SECONDS - start)) s, CPU (user, system) of merge and report $(tail -1 "$out/logs/times.txt")"
tail -1 "$out/report.txt" >"$build/results/coverage.txt"
exit "$status"
