#!/usr/bin/env bash
# Build and run the decoder-core, shifter and layer sequencer tests
set -u
# Reuse the mutant runner's build with CRN_PREBUILT=1
prebuilt() { [ "${CRN_PREBUILT:-0}" = 1 ] && [ -x "$1" ]; }
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/core}
vectors=${2:-$root/build/vectors}
seed=${3:-1}
# Optional selection, from CORE_CASES or the fourth argument: runs written as
# CASE or CASE:MODE (MODE normal, quick, faults or one test of the fault set),
# or the unit benches tiny_ref, shift_tb, layer_seq_tb, scoreboard_tb and iter_ctrl_tb
only=${4:-${CORE_CASES:-}}
mkdir -p "$build"
build=$(cd "$build" && pwd)
mkdir -p "$vectors"
vectors=$(cd "$vectors" && pwd)
cd "$root"
# Coverage build with CRN_COVERAGE=1, one data file per run. Its counters keep
# Verilator from splitting always blocks, which it then reports as loops
# (UNOPTFLAT), so that warning is off in the coverage build only.
coverage=""
[ "${CRN_COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user -Wno-UNOPTFLAT"
covfile() { [ -n "$coverage" ] && echo "+verilator+coverage+file+$1"; }
jobs=${CRN_JOBS:-$(nproc 2>/dev/null || echo 2)}
passed=0
failed=0

# Testbench waivers: checkers and stimulus use blocking waits, initialised
# module variables and a reset sampled by stimulus processes, none of which
# is design logic
tb_flags=($coverage --binary --timing --assert -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
  -Wno-BLKSEQ -Wno-INITIALDLY -Wno-PROCASSINIT -Wno-SYNCASYNCNET
  --x-assign unique --x-initial unique -j "${CRN_JOBS:-0}" --timescale 1ns/1ps)
run_flags=(+verilator+rand+reset+2 +verilator+seed+"$seed" ${CRN_SIM_PLUSARGS:-})

# Whether a bench or case is selected
wanted() {
  [ -z "$only" ] && return 0
  [[ " $only " == *" $1 "* ]]
}

tally() {
  local log=$1
  local p f
  grep -E '^(PASS|FAIL)' "$log"
  p=$(grep -c '^PASS' "$log")
  f=$(grep -c '^FAIL' "$log")
  if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "FAIL $(basename "$log" .log): no result line, see $log"
    tail -5 "$log"
    f=$((f + 1))
  fi
  passed=$((passed + p))
  failed=$((failed + f))
}

build_tb() {
  local name=$1
  shift
  # Compile the unit benches at -O0, because they simulate for seconds, and
  # the core bench at -O1, because -O0 slows its many runs ninefold. A
  # caller's own choice in MAKEFLAGS, such as the mutant runner's, stands.
  local opt=(-MAKEFLAGS OPT_FAST=-O0)
  [ "$name" = crn_core_tb ] && opt=(-MAKEFLAGS OPT_FAST=-O1)
  [[ ${MAKEFLAGS:-} == *OPT_FAST=* ]] && opt=()
  prebuilt "$build/$name/tb" && return 0
  echo "core: building $name"
  if ! verilator "${tb_flags[@]}" "${opt[@]}" --top-module "$name" --Mdir "$build/$name" -o tb "$@" \
      >"$build/$name.build.log" 2>&1; then
    grep -E '^%' "$build/$name.build.log" | head -20
    echo "FAIL build $name (see $build/$name.build.log)"
    failed=$((failed + 1))
    return 1
  fi
}

# Vectors from the reference model
if [ ! -s "$vectors/cases.txt" ]; then
  echo "core: writing vectors to $vectors"
  python3 dv/model/gen_core_vectors.py --out "$vectors" >"$build/vectors.log" 2>&1 || {
    tail -5 "$build/vectors.log"
    echo "FAIL vectors"
  }
fi

# Independent decoder against the model's vectors
if [ -s "$vectors/cases.txt" ] && wanted tiny_ref; then
  echo "core: independent decoder check of the vectors"
  python3 dv/core/tiny_ref.py "$vectors" >"$build/tiny_ref.log" 2>&1
  tally "$build/tiny_ref.log"
fi

# Shifter
if wanted shift_tb && build_tb shift_tb rtl/crn_pkg.sv rtl/core/crn_shift.sv dv/chk/crn_shift_chk.sv \
    dv/core/crn_core_binds.sv dv/core/shift_tb.sv; then
  echo "core: running shift_tb"
  "$build/shift_tb/tb" "${run_flags[@]}" $(covfile "$build/shift_tb.dat") >"$build/shift_tb.log" 2>&1
  tally "$build/shift_tb.log"
fi

# Layer sequencer
if wanted layer_seq_tb && build_tb layer_seq_tb rtl/crn_pkg.sv rtl/core/crn_layer_seq.sv dv/chk/crn_layer_seq_chk.sv \
    dv/core/crn_core_binds.sv dv/core/layer_seq_tb.sv; then
  echo "core: running layer_seq_tb"
  "$build/layer_seq_tb/tb" "${run_flags[@]}" $(covfile "$build/layer_seq_tb.dat") >"$build/layer_seq_tb.log" 2>&1
  tally "$build/layer_seq_tb.log"
fi

# Column scoreboard, the proof harness's properties under random traffic
if wanted scoreboard_tb && build_tb scoreboard_tb rtl/crn_pkg.sv rtl/core/crn_col_scoreboard.sv \
    dv/formal/scoreboard/crn_col_scoreboard_formal.sv dv/core/scoreboard_tb.sv; then
  echo "core: running scoreboard_tb"
  "$build/scoreboard_tb/tb" "${run_flags[@]}" $(covfile "$build/scoreboard_tb.dat") >"$build/scoreboard_tb.log" 2>&1
  tally "$build/scoreboard_tb.log"
fi

# Iteration control, the stop rule and results under random reports
if wanted iter_ctrl_tb && build_tb iter_ctrl_tb rtl/crn_pkg.sv rtl/core/crn_popcount.sv \
    rtl/core/crn_iter_ctrl.sv dv/core/iter_ctrl_tb.sv; then
  echo "core: running iter_ctrl_tb"
  "$build/iter_ctrl_tb/tb" "${run_flags[@]}" $(covfile "$build/iter_ctrl_tb.dat") >"$build/iter_ctrl_tb.log" 2>&1
  tally "$build/iter_ctrl_tb.log"
fi

# Decoder core against the model's vectors
core_files=(-f dv/macros/macros.f)
if [ -s rtl/core/core.f ]; then
  core_files+=(-f rtl/core/core.f)
else
  core_files+=(rtl/crn_pkg.sv rtl/common/crn_ram_1p.sv rtl/common/crn_ram_1r1w.sv rtl/core/*.sv)
fi
# Bound checkers of every core unit, each file carries its own bind
for unit in shift layer_seq col_scoreboard check_issue check_update check_pipe iter_ctrl core_mem dec_core; do
  [ -f "dv/chk/crn_${unit}_chk.sv" ] && core_files+=("dv/chk/crn_${unit}_chk.sv")
done
core_files+=(-Idv/core dv/core/crn_core_binds.sv dv/core/core_code_store_model.sv dv/core/crn_core_tb.sv)

# Pick the core runs, every case and the fault set on the use case 1 code
runs=()
if [ -z "$only" ]; then
  if [ -s "$vectors/cases.txt" ]; then
    while read -r name; do runs+=("$name normal"); done <"$vectors/cases.txt"
  fi
  runs+=("uc1_fixed10_0 faults")
else
  for item in $only; do
    case "$item" in
      tiny_ref | shift_tb | layer_seq_tb | scoreboard_tb | iter_ctrl_tb) ;;
      *:*) runs+=("${item%%:*} ${item#*:}") ;;
      *) runs+=("$item normal") ;;
    esac
  done
fi

if [ ${#runs[@]} -gt 0 ] && build_tb crn_core_tb "${core_files[@]}"; then
  if [ ! -s "$vectors/cases.txt" ]; then
    echo "FAIL core cases: no vectors"
    failed=$((failed + 1))
  else
    mkdir -p "$build/cases"
    echo "core: running ${#runs[@]} core runs on $jobs jobs"
    # One simulation per run
    printf '%s\n' "${runs[@]}" |
      xargs -P "$jobs" -L 1 bash -c '
        name=$0; mode=$1
        log='"$build"'/cases/${name}_${mode}.log
        cov=""
        [ -n "'"$coverage"'" ] && cov=+verilator+coverage+file+'"$build"'/cases/${name}_${mode}.dat
        timeout 3000 '"$build"'/crn_core_tb/tb '"${run_flags[*]}"' +case='"$vectors"'/$name \
          +name=$name +mode=$mode $cov >"$log" 2>&1
        echo "core: $name $mode done, $(grep -c "^PASS" "$log") passed, $(grep -c "^FAIL" "$log") failed"'
    for run in "${runs[@]}"; do
      tally "$build/cases/${run% *}_${run#* }.log"
    done
    for run in "${runs[@]}"; do
      [[ $run == uc1_*" normal" ]] && grep -hE '^  (full run|decode|stalls|column stalls)' \
        "$build/cases/${run% *}_normal.log"
    done | sort | uniq -c | sed 's/^/core perf: /'
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
