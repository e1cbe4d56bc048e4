#!/usr/bin/env bash
# Decoder core smoke test against the reference model's core vectors
set -u
build=${1:-build}/core_smoke
mkdir -p "$build"
status=0

echo "core smoke: writing model vectors"
if ! python3 dv/model/gen_core_vectors.py --out "$build/vectors" >"$build/vectors.log" 2>&1; then
  echo "FAIL core smoke: vector generation (see $build/vectors.log)"
  exit 1
fi

for lanes in 256 32; do
  echo "core smoke: building LANES=$lanes"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0 \
      --x-assign unique --x-initial unique -GLANES=$lanes --top-module tb_core_smoke \
      -f dv/macros/macros.f -f rtl/core/core.f \
      dv/chk/crn_col_scoreboard_chk.sv dv/chk/crn_check_update_chk.sv \
      dv/chk/crn_check_pipe_chk.sv dv/chk/crn_dec_core_chk.sv \
      dv/core_smoke/tb_core_smoke.sv --Mdir "$build/obj$lanes" -o tb \
      >"$build/build$lanes.log" 2>&1; then
    echo "FAIL core smoke LANES=$lanes: build (see $build/build$lanes.log)"
    status=1
    continue
  fi
  echo "core smoke: running LANES=$lanes"
  timeout 900 "$build/obj$lanes/tb" +vectors="$build/vectors" +verilator+rand+reset+2 \
    +verilator+seed+$lanes | tee "$build/run$lanes.log" | grep -E "^(PASS|FAIL|SKIP)"
  if grep -q "^PASS: core smoke" "$build/run$lanes.log" && ! grep -q "^FAIL" "$build/run$lanes.log"; then
    echo "PASS core smoke LANES=$lanes"
  else
    echo "FAIL core smoke LANES=$lanes"
    status=1
  fi
done
exit $status
