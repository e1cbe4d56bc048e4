#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)
passed=0
failed=0
if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL formal: sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi
mapfile -t proofs < <(find "$root/dv/formal" -name '*.sby' | sort)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  echo "0 passed, 1 failed"
  exit 1
fi
for proof in "${proofs[@]}"; do
  folder=$(dirname "$proof")
  name=$(basename "$folder")_$(basename "$proof" .sby)
  echo "formal: $name"
  # Run from the proof's folder because the file lists are relative to it
  # Limit each solver's CPU time rather than the wall time alone, so that a
  # loaded 2-core machine does not end a proof early. Every proof takes well
  # under a minute of CPU, so a proof that reaches a limit has regressed.
  # Time the proof with its solvers, which sby waits for
  (cd "$folder" && ulimit -t 600 && /usr/bin/time -f '%e %U %S' -o "$out/$name.time" \
    timeout 1800 sby -f -d "$out/$name" "$(basename "$proof")") \
    >"$out/$name.log" 2>&1
  spent=$(awk 'END { printf "%.0f s wall, %.0f s CPU", $1, $2 + $3 }' "$out/$name.time" 2>/dev/null)
  if grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name ($spent)"
    passed=$((passed + 1))
  else
    echo "FAIL $name ($spent, see $out/$name.log)"
    grep -E "summary|ERROR|failed assertion" "$out/$name.log" | tail -8
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
