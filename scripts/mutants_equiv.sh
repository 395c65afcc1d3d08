#!/usr/bin/env bash
# =============================================================================
# mutants_equiv.sh
# Prove a mutated unit equal to the original
# =============================================================================
# usage: scripts/mutants_equiv.sh GOLD_ROOT GATE_ROOT RTL_FILE [UNMATCHED...]
# Both trees are read whole with the unit of RTL_FILE as top, flattened, and
# every matched register and output is proved equal by induction over two
# cycles. UNMATCHED names internal signals that are not paired, such as the
# register the mutated line assigns, which may differ in reset while the
# outputs do not. Exit 0 only when every equivalence point is proved.
set -euo pipefail

gold=$1
gate=$2
unit=$(basename "$3" .sv)
shift 3
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ports are always paired
for name in "$@"; do
  case "$name" in
    *_i|*_o|*_ni) echo "mutants_equiv.sh: $name is a port and stays matched" >&2; exit 2 ;;
  esac
  echo "$name"
done > "$work/unmatched"

read_tree() {
  echo "read_slang -I$1/rtl $(sed -e "s#\${URN_ROOT}#$1#g" -e '/^\/\//d' -e '/^+incdir/d' \
    "$1/rtl/urn_tdmr3.f" | tr '\n' ' ') --top $unit"
}

cat > "$work/equiv.ys" <<YS
$(read_tree "$gold")
prep -top $unit
flatten
rename $unit gold
design -stash gold
$(read_tree "$gate")
prep -top $unit
flatten
rename $unit gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $work/unmatched gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS

TMPDIR=/tmp yosys -q "$work/equiv.ys"
