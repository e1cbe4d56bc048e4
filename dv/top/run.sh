#!/usr/bin/env bash
# Top-level testbench build and run
#
# Usage: dv/top/run.sh TEST [SEED]    build if needed, run one test
#        dv/top/run.sh all [SEED]     run every test in order
#        dv/top/run.sh list           print the test names

set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD=${CRN_TOP_BUILD:-$ROOT/build/top}
BIN=$BUILD/obj/crn_tb
TIME_LIMIT=${CRN_TOP_TIME_LIMIT:-3600}

# Test names, one per line in dv/top/tests.txt, blank lines and # comments skipped
TESTS=$(sed -e 's/#.*//' "$ROOT/dv/top/tests.txt" | tr -s ' \t\n' ' ')

TB_FILES="-f dv/chk/chk.f dv/top/crn_tb_binds.sv dv/top/crn_tb_apb.sv dv/top/crn_tb_axi_mem.sv dv/top/crn_tb_rx_src.sv
dv/top/crn_tb_tx_sink.sv dv/top/crn_tb_top.sv"

# Collect the design file list: macro models first, because the RAM wrappers use their package
design_files() {
  if [ ! -f "$ROOT/rtl/crn_top.f" ] || [ ! -f "$ROOT/dv/macros/macros.f" ]; then
    echo "run.sh: rtl/crn_top.f or dv/macros/macros.f is missing" >&2
    return 1
  fi
  echo "-f dv/macros/macros.f -f rtl/crn_top.f"
}

# Build once, again only when a source is newer than the binary
build() {
  local design
  design=$(design_files) || return 1
  mkdir -p "$BUILD/logs" "$BUILD/vec"
  if [ -x "$BIN" ] && [ -z "$(cd "$ROOT" && find rtl dv/top dv/macros dv/chk -newer "$BIN" \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.v' -o -name '*.f' \) 2>/dev/null | head -1)" ]; then
    return 0
  fi
  echo "run.sh: building into build/top"
  # UNUSEDSIGNAL is waived inside the testbench files only, with its reason there.
  (cd "$ROOT" && verilator --binary --timing --assert -Wall -j "${CRN_JOBS:-0}" \
      --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1" \
      --x-assign unique --x-initial unique --timescale 1ns/100ps \
      --top-module crn_tb_top -Idv/top -Idv/macros -Irtl \
      rtl/lint/waivers.vlt dv/top/waivers.vlt --Mdir "$BUILD/obj" -o crn_tb $design $TB_FILES) > "$BUILD/logs/build.log" 2>&1
  local status=$?
  if [ $status -ne 0 ] || [ ! -x "$BIN" ]; then
    grep -E '%(Error|Warning)' "$BUILD/logs/build.log" | head -40
    echo "run.sh: build FAILED (see build/top/logs/build.log)"
    return 1
  fi
  echo "run.sh: build done"
}

# Generate vectors and run one test; the last line decides
run_one() {
  local test=$1 seed=$2 extra=${3:-}
  local vec=$BUILD/vec/${test}_s${seed}.vec
  local log=$BUILD/logs/${test}_s${seed}.log
  echo "=== $test seed $seed"
  if ! (cd "$ROOT" && python3 dv/top/gen_top_vectors.py "$test" "$seed" "$vec"); then
    echo "$test: FAIL (vector generation)"
    return 1
  fi
  (cd "$BUILD" && timeout "$TIME_LIMIT" "$BIN" +test="$test" +vec="$vec" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" $extra) 2>&1 | tee "$log"
  if grep -qx "$test: PASS" "$log"; then
    return 0
  fi
  if ! grep -q "^$test: FAIL" "$log"; then
    echo "$test: FAIL (no result line, crash or time-out)"
  fi
  return 1
}

main() {
  local target=${1:-}
  local seed=${2:-1}
  case "$target" in
    "" | -h | --help)
      sed -n 3,6p "$0"
      return 2
      ;;
    list)
      echo $TESTS
      return 0
      ;;
  esac
  build || { echo "$target: FAIL (build)"; return 1; }
  if [ "$target" = all ]; then
    local passed=0 failed=0 known=0 failures="" reason
    for test in $TESTS; do
      # A test listed as a known failure runs with a shorter cycle watchdog to
      # keep the suite's run time down; its verdict does not depend on it
      local extra=""
      grep -qE "^$test[[:space:]]" "$ROOT/dv/top/known_failures.txt" 2>/dev/null &&
        extra="+max_cycles=${CRN_KNOWN_LIMIT:-150000}"
      if run_one "$test" "$seed" "$extra"; then
        passed=$((passed + 1))
        echo "PASS $test"
      else
        # A failing test listed as a known issue is reported but does not fail the run
        reason=$(grep -E "^$test[[:space:]]" "$ROOT/dv/top/known_failures.txt" 2>/dev/null | cut -f2-)
        if [ -n "$reason" ]; then
          known=$((known + 1))
          echo "KNOWN $test: $reason"
        else
          failed=$((failed + 1))
          failures="$failures $test"
          echo "FAIL $test"
        fi
      fi
    done
    [ -n "$failures" ] && echo "failed:$failures"
    echo "known issues: $known tests fail as listed in dv/top/known_failures.txt"
    echo "$passed passed, $failed failed"
    [ $failed -eq 0 ]
    return
  fi
  if ! echo $TESTS | tr ' ' '\n' | grep -qx "$target"; then
    echo "run.sh: unknown test $target (try: dv/top/run.sh list)"
    return 2
  fi
  run_one "$target" "$seed"
}

main "$@"
