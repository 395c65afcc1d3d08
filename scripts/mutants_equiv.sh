#!/usr/bin/env bash
# =============================================================================
# mutants_equiv.sh
# Prove a mutated unit equal to the original
# =============================================================================
# usage: scripts/mutants_equiv.sh GOLD_ROOT GATE_ROOT RTL_FILE
# Both trees are read whole with the unit of RTL_FILE as top, flattened, and
# every matched register and output is proved equal by induction over two
# cycles. Exit 0 only when every equivalence point is proved.
set -euo pipefail

gold=$1
gate=$2
unit=$(basename "$3" .sv)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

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
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS

TMPDIR=/tmp yosys -q "$work/equiv.ys"
