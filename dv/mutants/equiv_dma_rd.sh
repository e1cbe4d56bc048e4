#!/usr/bin/env bash
# Equivalence proof of a read engine mutant with Yosys
#
# Usage: dv/mutants/equiv_dma_rd.sh ID [BUILD]
# Applies the row's new text to a copy of rtl/dma/crn_dma_rd.sv, reads the
# product and the copy, pairs their signals by name (equiv_make) and proves
# every pair by SAT and induction. Passes only on "Equivalence successfully
# proven" with no unproven pair.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
id=${1:?usage: equiv_dma_rd.sh ID [BUILD]}
out=$(mkdir -p "${2:-$root/build/equiv}/$id" && cd "${2:-$root/build/equiv}/$id" && pwd)
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
cd "$root"

# Find the row and make the mutated copy
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "$row" ] || [ "$(cut -f4 <<<"$row")" != rtl/dma/crn_dma_rd.sv ]; then
  echo "FAIL $id: no row of rtl/dma/crn_dma_rd.sv"
  exit 1
fi
echo "equiv: $id, making the mutated copy"
if ! python3 - "$row" "$out/crn_dma_rd.sv" <<'PY'; then
import sys
fields = sys.argv[1].split("\t")
line, old, new = int(fields[4]), fields[5], fields[6]
lines = open(fields[3]).read().split("\n")
if lines[line - 1].strip() != old:
    sys.exit(f"line {line} does not hold the old text")
lines[line - 1] = lines[line - 1].replace(old, new)
open(sys.argv[2], "w").write("\n".join(lines))
PY
  echo "FAIL $id: old text not found"
  exit 1
fi

# Read both designs with the macros as black boxes
macros=""
for f in "$platform"/fakeregfile*.lib; do macros="$macros read_liberty -lib $f;"; done
common="rtl/crn_pkg.sv rtl/common/crn_secded_enc.sv rtl/common/crn_secded_dec.sv rtl/common/crn_ram_1r1w.sv"
cat >"$out/equiv.ys" <<YS
$macros
read_slang $common rtl/dma/crn_dma_rd.sv --top crn_dma_rd
prep -top crn_dma_rd
flatten
rename crn_dma_rd gold
design -stash gold
$macros
read_slang $common $out/crn_dma_rd.sv --top crn_dma_rd
prep -top crn_dma_rd
flatten
rename crn_dma_rd gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
$macros
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct
equiv_status -assert
YS
echo "equiv: $id, proving"
timeout "${EQUIV_TIMEOUT:-3600}" yosys -q -l "$out/equiv.log" -s "$out/equiv.ys" >/dev/null 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "Equivalence successfully proven" "$out/equiv.log"; then
  grep "Of those cells" "$out/equiv.log" | tail -1
  echo "PASS $id equivalent"
  exit 0
fi
[ $rc -eq 124 ] && echo "FAIL $id: time-out, see $out/equiv.log" || echo "FAIL $id: not proved, see $out/equiv.log"
exit 1
