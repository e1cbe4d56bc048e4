#!/usr/bin/env bash
# Gate-level runs of the synthesized control unit, decoder core and subsystem in Icarus
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/gls}" && cd "${1:-build/gls}" && pwd)
flow_name=gls
design=all
lanes=${GLS_LANES:-32}
case_name=${GLS_CASE:-z16_clean}
top_code=${GLS_TOP_CODE:-z16_mb3}
benches=" ${GLS_BENCHES:-ctrl core top} "
vectors=${GLS_VECTORS:-$out/vectors}
result_file=$out/result.txt
: >"$result_file"
source "$repo/syn/flow_common.sh"
cd "$repo"

check_tools
command -v iverilog >/dev/null || fail "iverilog not found"
command -v vvp >/dev/null || fail "vvp not found"
cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=()
for group in AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SEQ_RVT_TT_220101 \
  SIMPLE_RVT_TT_201020; do
  [ -f "$cells_dir/asap7sc7p5t_$group.v" ] || fail "cell models $group not found"
  cell_models+=("$cells_dir/asap7sc7p5t_$group.v")
done
for bench in $benches; do
  case "$bench" in
    ctrl | core | top) ;;
    *) fail "unknown bench $bench in GLS_BENCHES" ;;
  esac
done
passed=0
failed=0

# Synthesize a block with the project flow into its own folder. A netlist
# newer than every RTL source is reused. The subsystem keeps its hierarchy
# (SYNTH_HIERARCHICAL), because Abc does not finish the flattened design as
# one network; each module above the platform's minimum size is mapped alone.
netlist_of() {
  echo "$out/synth_$1/results/asap7/${1}_lanes$2/base/1_2_yosys.v"
}
synthesize() {
  local block=$1 block_lanes=$2 block_params=${3:-} hierarchical=${4:-0} netlist start
  netlist=$(netlist_of "$block" "$block_lanes")
  if [ -s "$netlist" ] && [ -z "$(find rtl -newer "$netlist" -name '*.sv' | head -1)" ]; then
    echo "gls: netlist of $block LANES=$block_lanes is newer than the RTL and is reused"
    return 0
  fi
  echo "gls: synthesizing $block LANES=$block_lanes $block_params hierarchical=$hierarchical"
  start=$(date +%s)
  if ! DESIGN=$block LANES=$block_lanes HIER_BLOCKS= SYNTH_BUILDS=default \
    SYNTH_PARAMS="$block_params" PATH_COUNT=1 SYNTH_HIERARCHICAL=$hierarchical \
    syn/run_synth.sh "$out/synth_$block" >"$out/synth_$block.log" 2>&1; then
    grep -E "^FAIL" "$out/synth_$block.log" | head -3
    # A block that misses timing is still simulated, its netlist is complete
    grep -qE "^FAIL synth $block LANES=$block_lanes: " "$out/synth_$block.log" || {
      echo "FAIL gls $block: synthesis failed, see $out/synth_$block.log"
      return 1
    }
  fi
  [ -s "$netlist" ] || {
    echo "FAIL gls $block: netlist missing"
    return 1
  }
  echo "gls: $block synthesized in $(($(date +%s) - start)) s"
}

# Compile one testbench against a netlist and run it
run_bench() {
  local name=$1
  shift
  echo "gls: compiling $name"
  if ! iverilog -g2012 -o "$out/$name.vvp" -s "$name" "$@" >"$out/$name.build.log" 2>&1; then
    grep -v "sorry: ifnone" "$out/$name.build.log" | head -20
    echo "FAIL $name: build failed, see $out/$name.build.log" | tee -a "$result_file"
    failed=$((failed + 1))
    return
  fi
  echo "gls: running $name"
  timeout "${GLS_TIMEOUT:-7200}" vvp -n "$out/$name.vvp" "${plusargs[@]}" >"$out/$name.log" 2>&1
  grep -E "^(PASS|FAIL)" "$out/$name.log" | tee -a "$result_file"
  if ! grep -qE "^[0-9]+ passed, [0-9]+ failed" "$out/$name.log"; then
    echo "FAIL $name: no result line, see $out/$name.log" | tee -a "$result_file"
    failed=$((failed + 1))
  fi
  passed=$((passed + $(grep -c "^PASS" "$out/$name.log")))
  failed=$((failed + $(grep -c "^FAIL" "$out/$name.log")))
}

# Synthesize the netlists of the chosen benches side by side, each in its own
# folder and log, and stop if any of them failed
pids=()
names=()
if [[ "$benches" == *" ctrl "* ]]; then
  synthesize crn_ctrl 256 &
  pids+=($!)
  names+=(crn_ctrl)
fi
if [[ "$benches" == *" core "* ]]; then
  synthesize crn_dec_core "$lanes" &
  pids+=($!)
  names+=(crn_dec_core)
fi
if [[ "$benches" == *" top "* ]]; then
  synthesize crn_top 32 "NUM_CORES 1" 1 &
  pids+=($!)
  names+=(crn_top)
fi
for index in "${!pids[@]}"; do
  wait "${pids[$index]}" || fail "synthesis of ${names[$index]} failed, see $out/synth_${names[$index]}.log"
done

# RAM macro models that start unknown
python3 dv/gls/gen_macros.py "$out/macros.v" || fail "macro models not written"

# Control unit, reset and one APB and ring sequence
if [[ "$benches" == *" ctrl "* ]]; then
  netlist=$(netlist_of crn_ctrl 256)
  plusargs=()
  run_bench tb_gls_ctrl rtl/crn_pkg.sv "${cell_models[@]}" "$netlist" dv/gls/tb_gls_ctrl.sv
fi

# Decoder core at reduced lanes, reset and one decode vector of the reference model
if [[ "$benches" == *" core "* ]]; then
  if [ ! -s "$vectors/$case_name/code.hex" ]; then
    echo "gls: writing vectors to $vectors"
    python3 dv/model/gen_core_vectors.py --out "$vectors" >"$out/vectors.log" 2>&1 ||
      fail "vectors not written, see $out/vectors.log"
  fi
  [ -s "$vectors/$case_name/code.hex" ] || fail "vector $case_name not found in $vectors"
  netlist=$(netlist_of crn_dec_core "$lanes")
  plusargs=("+case=$vectors/$case_name")
  run_bench tb_gls_core -Ptb_gls_core.LANES="$lanes" rtl/crn_pkg.sv "${cell_models[@]}" \
    "$out/macros.v" "$netlist" dv/gls/tb_gls_core.sv
fi

# Subsystem at one core and 32 lanes, one TX job and one line frame
if [[ "$benches" == *" top "* ]]; then
  echo "gls: writing the subsystem vector to $out/top_vector"
  python3 dv/gls/gen_top_vector.py "$out/top_vector" "$top_code" >"$out/top_vector.log" 2>&1 ||
    fail "subsystem vector not written, see $out/top_vector.log"
  netlist=$(netlist_of crn_top 32)
  plusargs=("+vector=$out/top_vector")
  run_bench tb_gls_top -Idv/gls rtl/crn_pkg.sv "${cell_models[@]}" "$out/macros.v" "$netlist" \
    dv/gls/tb_gls_top.sv
fi

echo "$passed passed, $failed failed" | tee -a "$result_file"
[ "$failed" -eq 0 ]
