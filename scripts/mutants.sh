#!/usr/bin/env bash
# Mutant runner
set -u
# Usage: scripts/mutants.sh [--ci] [build folder] [UNIT...]
# With --ci, only rows with a targeted command run, each against that command,
# and the committed record is left alone. The rows of one test script then
# share one build of a generated copy that selects each row's change by the
# plusarg +crn_mutant=N (scripts/mutant_schemata.py, see doc/mutants.rst).
# Environment: MUTANT_JOBS (default 4, with --ci the number of cores),
# MUTANT_TIMEOUT in CPU seconds per process (default 2400, with --ci 1500;
# wall-clock backstop four times as long, with --ci eight times),
# MUTANT_IDS (space-separated row ids, default every row), SEED (default 1),
# CRN_CCACHE_DIR (compiler cache, default one in the build folder),
# MUTANT_TOP_GATE (a file that top-level rows wait for, none by default),
# MUTANT_SCHEMATA_OPT (compiler optimisation of the shared builds, default -O0)
root=$(cd "$(dirname "$0")/.." && pwd)
ci=0
if [ "${1:-}" = --ci ]; then
  ci=1
  shift
fi
out=${1:-$root/build/mutants}
shift || true
units=("$@")
if [ $ci -eq 1 ]; then
  jobs=${MUTANT_JOBS:-$(nproc 2>/dev/null || echo 2)}
  limit=${MUTANT_TIMEOUT:-1500}
else
  jobs=${MUTANT_JOBS:-4}
  limit=${MUTANT_TIMEOUT:-2400}
fi
# The limit is CPU time of each process, so that a row that waits for a
# shared core is not ended. Four times as much wall-clock time ends a row
# that stops using CPU. With --ci the rows run at a low priority beside the
# tests, and on a two-core machine a top-level row can wait most of the run
# for a core, so there the wall-clock backstop lies past CI's own limit.
wall=$((limit * 4))
[ $ci -eq 1 ] && wall=$((limit * 8))
only=${MUTANT_IDS:-}
seed=${SEED:-1}
table=$root/dv/mutants/mutants.tsv
record=$root/dv/mutants/results.tsv
waivers=$root/dv/mutants/waivers.tsv
waived=()
# More than two waivers voids them all
waiver_count=$(grep -v -E $'^(#|id\t)' "$waivers" 2>/dev/null | grep -c .)
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

if [ ! -s "$table" ]; then
  echo "FAIL no mutant table at $table"
  echo "0 passed, 1 failed"
  exit 1
fi

# Split the cores between the mutants in flight. nproc honours OMP_NUM_THREADS,
# so this also caps the per-case simulations that each test script starts.
cores=$(nproc 2>/dev/null || echo 2)
share=$((cores / jobs))
[ "$share" -lt 1 ] && share=1

# Share compiled objects between the builds of one testbench. A mutant
# changes one line, so most of its generated C++ is unchanged from the
# baseline build of the same test, and ccache returns those objects.
if [ $ci -eq 1 ]; then
  if command -v ccache >/dev/null 2>&1; then
    export OBJCACHE=ccache CCACHE_DIR=${CRN_CCACHE_DIR:-$out/ccache} CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=true
    export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
    export CCACHE_MAXSIZE=8G
    ccache --zero-stats >/dev/null 2>&1
  else
    echo "mutants: ccache not found, every mutant build compiles in full"
  fi
fi

# Pick the rows
selected() {
  local id=$1 unit=$2 u
  if [ -n "$only" ] && [[ " $only " != *" $id "* ]]; then
    return 1
  fi
  [ ${#units[@]} -eq 0 ] && return 0
  for u in "${units[@]}"; do
    [ "$u" = "$unit" ] && return 0
  done
  return 1
}

rows=()
while IFS=$'\t' read -r id unit kind file line old new test command; do
  [ "$id" = id ] && continue
  [ -z "$id" ] && continue
  if [ $ci -eq 1 ] && { [ -z "${command:-}" ] || [ "$command" = - ]; }; then
    continue
  fi
  selected "$id" "$unit" && rows+=("$id")
done <"$table"
if [ ${#rows[@]} -eq 0 ]; then
  echo "FAIL no mutant rows selected"
  echo "0 passed, 1 failed"
  exit 1
fi
mode="full suites"
[ $ci -eq 1 ] && mode="targeted tests"
echo "mutants: ${#rows[@]} rows, $mode, $jobs at a time, $limit s limit each, seed $seed"

# Field of one row, by id and column number
field() {
  awk -F '\t' -v id="$1" -v col="$2" '$1 == id { print $col; exit }' "$table"
}

# Test of one row: its suite, or with --ci its targeted command
row_test() {
  local command
  command=$(field "$1" 9)
  if [ $ci -eq 1 ] || [[ $command == "equiv "* ]]; then echo "$command"; else field "$1" 8; fi
}

# Copy the working tree without build output or history
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -a rtl dv scripts Makefile "$dest"/
  find "$dest" -name __pycache__ -type d -prune -exec rm -rf {} +
}

# Arguments of each unit test script; a targeted command takes none
test_args() {
  local test=$1 dir=$2
  if [ $ci -eq 1 ] || [[ $test == "equiv "* ]]; then
    echo ""
    return 0
  fi
  case "$test" in
    dv/core/run.sh) echo "$dir/build $out/vectors $seed" ;;
    dv/code/run.sh | dv/dma/run.sh | dv/dma/run_unload.sh | dv/ctrl/run.sh | dv/rx/run.sh | \
      dv/rx/run_arq.sh | dv/enc/run.sh | dv/rx/run_recovery.sh) echo "$dir/build $seed" ;;
    dv/top/run.sh) echo "all $seed" ;;
    *) return 1 ;;
  esac
}

# Vectors from the reference model, shared by every core mutant
need_vectors=0
for id in "${rows[@]}"; do
  [ "$(field "$id" 8)" = dv/core/run.sh ] && need_vectors=1
done
[ $ci -eq 1 ] && need_vectors=0
for id in "${rows[@]}"; do
  [[ $(row_test "$id") == *VECTORS* ]] && need_vectors=1
done
if [ "$need_vectors" -eq 1 ] && [ ! -s "$out/vectors/cases.txt" ]; then
  echo "mutants: writing core vectors to $out/vectors"
  if ! python3 dv/model/gen_core_vectors.py --out "$out/vectors" >"$out/vectors.log" 2>&1; then
    tail -5 "$out/vectors.log"
    echo "FAIL vectors, see $out/vectors.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# With --ci, each test script gets a generated copy of the tree that carries
# every one of its rows that can be selected at run time, and builds it once.
# The other rows keep their own copy and build.
schemata=""
declare -A script_rows
if [ $ci -eq 1 ]; then
  schemata=$out/schemata
  rm -rf "$schemata"
  mkdir -p "$schemata"
  for id in "${rows[@]}"; do
    test=$(row_test "$id")
    [[ $test == "equiv "* ]] || script_rows[${test%% *}]+=" $id"
  done
fi

# Schemata folder of a test command's script
script_dir() {
  local script=${1%% *}
  echo "$schemata/${script//\//_}"
}

# Generate a script's copy with its rows, less those given after the folder
generate() {
  local folder=$1 ids=() id
  shift
  for id in ${script_rows[$script]}; do
    [[ " $* " == *" $id "* ]] || ids+=("$id")
  done
  copy_tree "$folder/tree"
  [ ${#ids[@]} -eq 0 ] && { : >"$folder/rows.tsv"; return 0; }
  python3 "$root/scripts/mutant_schemata.py" --table "$table" --tree "$folder/tree" \
    --report "$folder/rows.tsv" "${ids[@]}" >"$folder/generate.log" 2>&1
}

# Rows of a script's copy whose generated line a failed build names
blamed() {
  local folder=$1 place
  grep -ohE '(rtl|dv)/[A-Za-z0-9_/.]+\.s?vh?:[0-9]+' "$folder"/build/*.log "$folder"/build/*/*.log \
    "$folder"/build/logs/*.log "$folder"/build/*/logs/*.log 2>/dev/null | sort -u | while read -r place; do
    awk -F '\t' -v place="$place" '$2 == "selectable" && $4 == place { print $1 }' "$folder/rows.tsv"
  done
}

# Point a row's build folder at every compiled testbench of the shared one
link_build() {
  local shared=$1 build=$2 obj
  mkdir -p "$build"
  find "$shared" -name '*.mk' -printf '%h\n' 2>/dev/null | sort -u | while read -r obj; do
    mkdir -p "$(dirname "$build/${obj#"$shared"/}")"
    ln -sfn "$obj" "$build/${obj#"$shared"/}"
  done
}

# Apply one row to a copy: nearest exact match of the stripped old text
apply_mutant() {
  python3 - "$@" <<'EOF'
import sys, pathlib
path, line, old, new = pathlib.Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = path.read_text().split("\n")
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if not hits:
    print("line gone")
    sys.exit(3)
index = min(hits, key=lambda i: (abs(i + 1 - line), i))
text = lines[index]
indent = text[: len(text) - len(text.lstrip())]
lines[index] = indent + new
path.write_text("\n".join(lines))
print(f"line {index + 1} (table {line})")
EOF
}

# Prove a copy's module equivalent to the product's, for a row whose command
# reads "equiv MODULE FILELIST [OPTION...]". The options go to read_slang on
# both sides, for example -G LANES=16 to prove a line that does not depend on
# the parameter at a size that finishes. Yosys's equivalence passes run on the whole
# module, the same SAT and induction proof that eqy runs per partition,
# because eqy's partitioning of a module into single bits takes far longer.
prove_equivalent() {
  local copy=$1 build=$2 module=$3 list=$4 options=${5:-} side tree lib macros
  mkdir -p "$build"
  if ! command -v yosys >/dev/null 2>&1; then
    echo "FAIL yosys not found"
    echo "0 passed, 1 failed"
    return 1
  fi
  # Read the register file macros of the RAM wrapper as black boxes
  macros=""
  for lib in "${FLOW_HOME:-/opt/orfs/flow}"/platforms/asap7/lib/NLDM/fakeregfile*.lib; do
    [ -f "$lib" ] && macros+="read_liberty -lib $lib; "
  done
  {
    for side in gold gate; do
      tree=$root
      [ $side = gate ] && tree=$copy
      echo "$macros"
      echo "read_slang --top $module $options $(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e "s|^|$tree/|" "$copy/$list" | tr '\n' ' ')"
      echo "prep -top $module"
      echo "flatten"
      echo "opt_clean -purge"
      echo "rename $module $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "$macros"
    echo "async2sync"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple -seq 2"
    echo "equiv_induct -seq 2"
    echo "equiv_status -assert"
  } >"$build/equiv.ys"
  echo "equiv: $module of the copy against the product"
  if yosys -q -l "$build/equiv.log" "$build/equiv.ys" >/dev/null 2>&1 &&
      grep -q "Equivalence successfully proven" "$build/equiv.log"; then
    echo "PASS $module equivalent"
    echo "1 passed, 0 failed"
    return 0
  fi
  echo "FAIL $module not proved equivalent, see $build/equiv.log"
  echo "0 passed, 1 failed"
  return 1
}

# Run one row in its own copy and write its result file
run_one() {
  local id=$1
  local unit kind file line old new test dir result evidence args start rc changed where script
  unit=$(field "$id" 2)
  kind=$(field "$id" 3)
  file=$(field "$id" 4)
  line=$(field "$id" 5)
  old=$(field "$id" 6)
  new=$(field "$id" 7)
  test=$(row_test "$id")
  dir=$out/$id
  start=$(date +%s)
  rm -rf "$dir/build" "$dir/result.tsv" "$dir/mutant.diff" "$dir/cpu.txt"
  mkdir -p "$dir"

  finish() {
    local cpu
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$1" "$(($(date +%s) - start))" "$2" \
      >"$dir/result.tsv"
    cpu=$(awk '{ total += $1 + $2 } END { printf "%.0f", total }' "$dir/cpu.txt" 2>/dev/null)
    echo "mutant $id: $1 after $(($(date +%s) - start)) s${cpu:+ ($cpu s CPU)}${2:+, $2}"
  }

  # A schemata row or baseline runs in the generated copy, any other row in its own.
  # A baseline whose rows all keep their own build runs in a plain copy too,
  # once its script's copy is there to tell, so that its testbench is not
  # built a second time from the generated copy for no row.
  local tree=$dir/tree shared="" select="" folder="" base_row base_used
  [ -n "$schemata" ] && [[ $test != "equiv "* ]] && folder=$(script_dir "$test")
  if [ -n "$folder" ] && [[ $id == BASELINE_* ]] && [ -f "$folder/rows.tsv" ]; then
    base_used=0
    for base_row in "${rows[@]}"; do
      [ "${base_of[$base_row]}" = "$id" ] || continue
      grep -q -P "^$base_row\tselectable\t" "$folder/rows.tsv" && base_used=1
    done
    [ $base_used -eq 0 ] && folder=""
  fi
  if [ -n "$folder" ] && { [[ $id == BASELINE_* ]] ||
      grep -q -P "^$id\tselectable\t" "$folder/rows.tsv" 2>/dev/null; }; then
    tree=$folder/tree
    shared=$folder/build
    script=${test%% *}
    # The first baseline of a script generates its copy
    if [[ $id == BASELINE_* ]] && [ ! -d "$tree" ]; then
      mkdir -p "$shared"
      if ! generate "$folder"; then
        finish ERROR "schemata generation failed, see $folder/generate.log"
        return
      fi
    fi
    if [[ $id == BASELINE_* ]]; then
      where="unmutated, schemata build without a selection"
    else
      select=${id#M}
      select=$((10#$select))
    fi
    mkdir -p "$dir/copy/$(dirname "$file")"
    [[ $id == BASELINE_* ]] || cp "$file" "$dir/copy/$file"
  else
    copy_tree "$tree"
    [[ $id == BASELINE_* ]] && where="unmutated"
  fi
  if [[ $id != BASELINE_* ]]; then
    local target=$tree/$file
    [ -n "$shared" ] && target=$dir/copy/$file
    if ! where=$(apply_mutant "$target" "$line" "$old" "$new"); then
      finish LINE_GONE "$file: $old"
      return
    fi
    changed=$(diff "$file" "$target" | grep -c '^[<>]')
    if [ "$changed" -ne 2 ]; then
      finish ERROR "$changed changed lines instead of one"
      return
    fi
    diff "$file" "$target" >"$dir/mutant.diff"
    [ -n "$select" ] && where="$where, schemata selection +crn_mutant=$select"
  fi

  if ! args=$(test_args "$test" "$dir"); then
    finish ERROR "unknown test command $test"
    return
  fi
  echo "mutant $id: $unit $kind, $file $where, running $test"
  if [[ $test == "equiv "* ]]; then
    read -r _ module list options <<<"$test"
    (ulimit -t "$limit"; /usr/bin/time -f '%U %S' -o "$dir/cpu.txt" timeout -k 60 "$wall" bash -c "$(declare -f prove_equivalent); root=$root; \
      prove_equivalent $dir/tree $dir/build $module $list '${options:-}'") >"$dir/test.log" 2>&1
    rc=$?
  elif [ -n "$shared" ]; then
    # A baseline builds in its script's shared folder, or reuses what an
    # earlier baseline of the script built there. A row links to those
    # builds and selects its own change.
    local build=$shared opt=${MUTANT_SCHEMATA_OPT:--O0} attempt dropped="" more
    if [ -n "$select" ]; then
      build=$dir/build
      link_build "$shared" "$build"
    fi
    # A row whose generated line does not build leaves the copy for its own
    # build, as its one-line mutant fails the same check there
    for attempt in 1 2 3 4; do
      (cd "$tree" && ulimit -t "$limit" && BUILD=$build SEED=$seed VECTORS=$out/vectors \
        CRN_JOBS=$share MAKEFLAGS="OPT_FAST=$opt OPT_GLOBAL=$opt" OMP_NUM_THREADS=$share \
        CRN_PREBUILT=1 CRN_SIM_PLUSARGS=${select:++crn_mutant=$select} \
        /usr/bin/time -a -f '%U %S' -o "$dir/cpu.txt" timeout -k 60 "$wall" bash -c "$test") \
        >"$dir/test.log" 2>&1
      rc=$?
      [ -z "$select" ] && grep -qE '^FAIL (build|[A-Za-z0-9_]+ \(?build\b)' "$dir/test.log" &&
        grep -q -P '\tselectable\t' "$folder/rows.tsv" || break
      more=$(blamed "$folder" | tr '\n' ' ')
      # With no generated line named, every row of the script builds on its own
      [ -z "${more// /}" ] && more=${script_rows[$script]}
      dropped+=" $more"
      echo "mutant $id: schemata build failed, rows ${more% } leave the copy"
      mv "$dir/test.log" "$dir/test_$attempt.log"
      generate "$folder" $dropped
      for more in $dropped; do printf '%s\tdropped\tits generated line does not build\t-\n' "$more"; done >>"$folder/rows.tsv"
    done
  elif [ $ci -eq 1 ]; then
    # Compile a row's own testbench without optimisation: its build costs far
    # more than the few seconds of simulation that a targeted test runs.
    (cd "$dir/tree" && ulimit -t "$limit" && BUILD=$dir/build SEED=$seed VECTORS=$out/vectors \
      CRN_JOBS=$share MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0" OMP_NUM_THREADS=$share \
      /usr/bin/time -f '%U %S' -o "$dir/cpu.txt" timeout -k 60 "$wall" bash -c "$test") \
      >"$dir/test.log" 2>&1
    rc=$?
  else
    # shellcheck disable=SC2086
    (cd "$dir/tree" && ulimit -t "$limit" && OMP_NUM_THREADS=$share \
      /usr/bin/time -f '%U %S' -o "$dir/cpu.txt" timeout -k 60 "$wall" bash "$test" $args) \
      >"$dir/test.log" 2>&1
    rc=$?
  fi

  # Prefer a failing check over a summary line that only points at a log
  evidence=$(grep -E '^FAIL' "$dir/test.log" | grep -v -m 1 ' (see ')
  [ -z "$evidence" ] && evidence=$(grep -m 1 -E '^FAIL' "$dir/test.log")
  if [[ $test == "equiv "* ]] && [[ $id != BASELINE_* ]]; then
    # A proof either shows the mutant equivalent or leaves it a survivor
    if [ "$rc" -eq 0 ] && grep -q '^PASS .* equivalent$' "$dir/test.log"; then
      finish EQUIVALENT "$(grep -m 1 '^PASS' "$dir/test.log")"
    else
      finish SURVIVED "not proved equivalent: $(grep -m 1 '^FAIL' "$dir/test.log")"
    fi
    return
  fi
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ] || [ "$rc" -eq 152 ]; then
    finish TIMEOUT "limit of $limit s of CPU or $wall s"
  elif grep -qE '^FAIL (build|[A-Za-z0-9_]+ \(?build\b)' "$dir/test.log"; then
    finish NOT_BUILT "$(grep -m 1 -E '^FAIL (build|[A-Za-z0-9_]+ \(?build\b)' "$dir/test.log")"
  elif [ "$rc" -ne 0 ] && [ -z "$evidence" ] && grep -q 'Assertion failed' "$dir/test.log"; then
    # A checker stopped the simulation before any verdict line
    finish KILLED "$(grep -m 1 'Assertion failed' "$dir/test.log" | sed -e 's/^\[[0-9]*\] //')"
  elif [ "$rc" -ne 0 ] && [ -n "$evidence" ] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$dir/test.log"; then
    # Failed checks, then a checker stopped the simulation before the summary
    finish KILLED "$evidence"
  elif ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$dir/test.log"; then
    finish ERROR "no result line (exit $rc), see $dir/test.log"
  elif [ "$rc" -ne 0 ] && [ -n "$evidence" ]; then
    # Add the first failed check or assertion behind it
    local detail
    detail=$(find "$dir/build" -name '*.log' | sort | xargs grep -l -x -F "$evidence" 2>/dev/null | head -1)
    [ -z "$detail" ] && detail=$dir/test.log
    detail=$(awk -v fail="$evidence" '
      $0 == fail { print first; exit }
      /^(PASS|FAIL)/ { first = "" }
      /^  error|Assertion failed/ && first == "" { first = $0 }' "$detail" |
      sed -e 's/^ *//' -e 's/^\[[0-9]*\] //')
    if [ -z "$detail" ]; then
      # Fall back to the log that the failure points at, then to any log
      local named
      named=$(sed -n 's/.*see \([^ )]*\.log\).*/\1/p' <<<"$evidence")
      detail=$( (cat "$named"; find "$dir/build" -name '*.log' | sort | xargs cat) 2>/dev/null |
        grep -m 1 -E '^  error|Assertion failed' | sed -e 's/^ *//' -e 's/^\[[0-9]*\] //')
    fi
    [ -n "$detail" ] && detail=" [$detail]"
    finish KILLED "${evidence//$out\//}$detail"
  elif [ "$rc" -eq 0 ] && [ -z "$evidence" ]; then
    finish SURVIVED "$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/test.log" | tail -1)"
  else
    finish ERROR "exit $rc against the log's verdict, see $dir/test.log"
  fi
}

# Drop a finished row's copy and build products, keeping its logs. Each row
# builds a whole testbench, and two hundred of them do not fit on the disk.
prune() {
  local dir=$out/$1
  rm -rf "$dir/tree" "$dir/copy"
  [ -d "$dir/build" ] && find "$dir/build" -type f ! -name '*.log' -delete
  [ -d "$dir/build" ] && find "$dir/build" -depth -type d -empty -delete
  return 0
}

# One unmutated run per test command shows that the test passes on the product
baselines=()
declare -A base_unit base_test base_of
for id in "${rows[@]}"; do
  test=$(row_test "$id")
  unit=$(field "$id" 2)
  for base in "${baselines[@]}"; do
    if [ "${base_test[$base]}" = "$test" ]; then
      base_of[$id]=$base
      continue 2
    fi
  done
  base=BASELINE_$unit
  [ -n "${base_unit[$base]:-}" ] && base=BASELINE_${unit}_$id
  base_unit[$base]=$unit
  base_test[$base]=$test
  base_of[$id]=$base
  baselines+=("$base")
done

# Stand-in table rows for the baselines
base_field() {
  case "$2" in
    2) echo "${base_unit[$1]}" ;;
    8 | 9) echo "${base_test[$1]}" ;;
    *) echo - ;;
  esac
}

# Run the baselines and rows, at most $jobs at a time. The baselines of each
# test script run one after another, because they build into the script's
# shared folder, and each row waits for its own baseline, so that the
# testbench it runs on is there.
declare -A last_of after
for id in "${baselines[@]}"; do
  script=${base_test[$id]%% *}
  [ -n "${last_of[$script]:-}" ] && after[$id]=${last_of[$script]}
  last_of[$script]=$id
done
for id in "${rows[@]}"; do
  after[$id]=${base_of[$id]}
done
for id in "${baselines[@]}" "${rows[@]}"; do
  rm -f "$out/$id/result.tsv"
done

# Hold the top-level rows until the gate file exists. make ci opens it once
# the test step's top-level builds are done, so that these rows find the
# build's objects in the shared cache instead of compiling them in full.
gate=${MUTANT_TOP_GATE:-}
gated() {
  local command
  if [[ $1 == BASELINE_* ]]; then command=${base_test[$1]}; else command=$(row_test "$1"); fi
  [ -n "$gate" ] && [ ! -e "$gate" ] && [[ $command == *run_top.sh* ]]
}
[ -n "$gate" ] && echo "mutants: top-level rows wait for $gate"
pending=("${baselines[@]}" "${rows[@]}")
while [ ${#pending[@]} -gt 0 ]; do
  started=""
  held=0
  for index in "${!pending[@]}"; do
    id=${pending[$index]}
    if gated "$id"; then
      held=1
      continue
    fi
    need=${after[$id]:-}
    if [ -z "$need" ] || [ -s "$out/$need/result.tsv" ]; then
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        wait -n
      done
      if [[ $id == BASELINE_* ]]; then
        (field() { base_field "$1" "$2"; }; run_one "$id"; prune "$id") &
      else
        (run_one "$id"; prune "$id") &
      fi
      unset "pending[$index]"
      started=$id
      break
    fi
  done
  # Nothing can start until a running job ends or the gate opens. With
  # neither, a baseline ended without a result, and the rows that wait for it
  # start.
  if [ -z "$started" ]; then
    if [ $held -eq 1 ]; then
      sleep 10
    elif [ -n "$(jobs -rp)" ]; then
      wait -n
    else
      for id in "${pending[@]}"; do after[$id]=""; done
    fi
  fi
  pending=("${pending[@]}")
done
wait
# Drop the shared builds, keeping their logs
if [ -n "$schemata" ]; then
  for folder in "$schemata"/*/; do
    [ -d "$folder/build" ] && find "$folder/build" -type f ! -name '*.log' ! -name '*.out' -delete
    rm -rf "$folder/tree"
    echo "mutants: $(basename "$folder"): $(grep -c -P '\tselectable\t' "$folder/rows.tsv" 2>/dev/null) rows on the schemata build, $(grep -c -v -P '\tselectable\t' "$folder/rows.tsv" 2>/dev/null) on their own"
  done
fi
[ -n "${OBJCACHE:-}" ] && ccache --show-stats 2>/dev/null | grep -iE '^(cacheable|  (hits|misses))' | sed 's/^ */mutants: ccache /'

# Tally: a kill passes, a survivor, time-out or error fails
passed=0
failed=0
excluded=()
broken_tests=""
summary=$out/results.tsv
{
  echo "# Written by scripts/mutants.sh from dv/mutants/mutants.tsv, seed $seed"
  printf 'id\tunit\tkind\tresult\tseconds\tevidence\n'
} >"$summary"
echo "mutants: results"
for id in "${baselines[@]}" "${rows[@]}"; do
  if [ ! -s "$out/$id/result.tsv" ]; then
    printf '%s\t-\t-\tERROR\t0\tno result\n' "$id" >"$out/$id/result.tsv"
  fi
  cat "$out/$id/result.tsv" >>"$summary"
  result=$(cut -f 4 "$out/$id/result.tsv")
  if [[ $id == BASELINE_* ]]; then
    if [ "$result" = SURVIVED ]; then
      echo "PASS $id: test passes on the unmutated tree"
      passed=$((passed + 1))
    else
      echo "FAIL $id: $result on the unmutated tree, see $out/$id/test.log"
      failed=$((failed + 1))
      broken_tests+=" $id "
    fi
    continue
  fi
  case "$result" in
    EQUIVALENT)
      echo "PASS $id proved equivalent"
      passed=$((passed + 1))
      ;;
    KILLED)
      # A kill by a test that fails on the product proves nothing
      if [[ $broken_tests == *" ${base_of[$id]} "* ]]; then
        echo "FAIL $id killed, but its test also fails on the unmutated tree"
        failed=$((failed + 1))
      else
        echo "PASS $id killed"
        passed=$((passed + 1))
      fi
      ;;
    NOT_BUILT | LINE_GONE)
      echo "---- $id $result, leaves the table"
      excluded+=("$id")
      ;;
    SURVIVED)
      # A waived survivor is reported with its reason and counts as neither
      reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$waivers")
      if [ -n "$reason" ] && [ "$waiver_count" -le 2 ]; then
        echo "WAIVED $id survived: $reason"
        waived+=("$id")
      else
        echo "FAIL $id $result"
        failed=$((failed + 1))
      fi
      ;;
    *)
      echo "FAIL $id $result"
      failed=$((failed + 1))
      ;;
  esac
done
# Add up the CPU time of every test run
cpu_total=$(for id in "${baselines[@]}" "${rows[@]}"; do cat "$out/$id/cpu.txt" 2>/dev/null; done |
  awk '{ total += $1 + $2 } END { printf "%.0f", total }')
echo "mutants: $cpu_total s of CPU in the baselines and rows"
[ ${#waived[@]} -gt 0 ] && echo "mutants: waived survivors: ${waived[*]}"
[ ${#excluded[@]} -gt 0 ] && echo "mutants: not counted: ${excluded[*]}"

echo "$passed passed, $failed failed"
[ $ci -eq 1 ] && { [ "$failed" -eq 0 ]; exit; }

# Keep the committed record of the rows that ran, and the other rows' last result
{
  head -2 "$summary"
  {
    if [ -s "$record" ]; then
      grep -v -E $'^(#|id\t)' "$record" | while IFS=$'\t' read -r id rest; do
        [ -s "$out/$id/result.tsv" ] && [[ " ${baselines[*]} ${rows[*]} " == *" $id "* ]] && continue
        printf '%s\t%s\n' "$id" "$rest"
      done
    fi
    tail -n +3 "$summary"
  } | sort -t $'\t' -k 1,1
} >"$record.new" && mv "$record.new" "$record"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
