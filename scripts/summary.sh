#!/usr/bin/env bash
# Sum the per-target result files into one closing line
set -u
dir=${1:-build/results}
passed=0
failed=0
shopt -s nullglob
files=("$dir"/*.txt)
if [ ${#files[@]} -eq 0 ]; then
  echo "no result files in $dir"
  echo "0 passed, 1 failed"
  exit 1
fi
for f in "${files[@]}"; do
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$f" | tail -1)
  if [ -z "$line" ]; then
    echo "$(basename "$f" .txt): no result line"
    failed=$((failed + 1))
    continue
  fi
  p=${line%% passed*}
  rest=${line#*passed, }
  q=${rest%% failed*}
  echo "$(basename "$f" .txt): $line"
  passed=$((passed + p))
  failed=$((failed + q))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
