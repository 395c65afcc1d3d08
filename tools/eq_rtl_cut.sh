#!/usr/bin/env bash
# =============================================================================
# eq_rtl_cut.sh
# Prove one unit of two source trees equal, register by register
# =============================================================================
# usage: tools/eq_rtl_cut.sh UNIT GOLDEN_ROOT CANDIDATE_ROOT OUTDIR
#   Both trees are read as by gatesyn ref, every register is cut into an input
#   and an output named after it, and Yosys proves the two sets of next states
#   and outputs equal for every input and register value. EQ_FLATTEN names
#   instance prefixes taken off the candidate's register names. The registers
#   of the two trees must pair one to one by name and width.
set -euo pipefail

unit=$1
golden=$(cd "$2" && pwd -P)
candidate=$(cd "$3" && pwd -P)
out=$4
root=$(cd "$(dirname "$0")/.." && pwd)
lib=${ASAP7_LIB_DIR:-/opt/orfs/flow/platforms/asap7/lib/NLDM}

rm -rf "$out"
mkdir -p "$out/golden" "$out/candidate"
work=$(cd "$out" && pwd -P)
start=$(date +%s)

# shellcheck source=tools/eq_sources.sh
. "$root/tools/eq_sources.sh"

boxes=()
for m in fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64; do
  boxes+=(--lib "$lib/$m.lib" --blackbox "$m")
done

# -----------------------------------------------------------------------------
# References of both trees, cut at the registers
# -----------------------------------------------------------------------------

for side in golden candidate; do
  tree=$golden
  prefixes=()
  if [ $side = candidate ]; then
    tree=$candidate
    read -r -a prefixes <<< "${EQ_FLATTEN:-}"
  fi
  # shellcheck disable=SC2046
  gatesyn ref --top "$unit" "${boxes[@]}" -I"$tree/rtl" \
    --findings "$work/$side/findings.txt" -o "$work/$side/ref.v" \
    $(sources "$tree") > "$work/$side/ref.log" 2>&1 \
    || { tail -20 "$work/$side/ref.log"; exit 1; }
  python3 "$root/tools/eq_cut.py" "$work/$side/ref.v" "$work/$side/cut.v" "$side" \
    ${prefixes[@]+"${prefixes[@]}"} > "$work/$side/registers.txt"
done

# The outputs of a macro would have to be cut as well, which is not done.
if grep -q '^module' "$work/golden/ref.v.boxes" "$work/candidate/ref.v.boxes"; then
  echo "$unit: holds macros, which this proof does not cut"
  exit 1
fi
if ! diff "$work/golden/registers.txt" "$work/candidate/registers.txt" \
  > "$work/registers.diff"; then
  head -20 "$work/registers.diff"
  echo "$unit: the registers do not pair by name and width"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

# Equal cells on equal inputs are merged first, so the cones that the split
# only moved vanish before the solver sees them.
cat > "$work/proof.ys" << YS
read_verilog -icells $work/golden/cut.v
read_verilog -icells $work/candidate/cut.v
proc
miter -equiv -flatten -make_assert golden candidate miter
hierarchy -top miter
opt -fast
opt_merge -share_all
opt -fast
stat
sat -verify -prove-asserts
YS

set +e
TMPDIR=/tmp yosys -q -l "$work/proof.log" "$work/proof.ys" > "$work/proof.out" 2>&1
rc=$?
set -e
seconds=$(( $(date +%s) - start ))
echo "$seconds" > "$work/time"
registers=$(wc -l < "$work/golden/registers.txt")
if [ $rc -eq 0 ] && grep -q 'SAT proof finished - no model found: SUCCESS' "$work/proof.log"; then
  echo "$unit: equivalent, $registers registers paired, $seconds s"
  echo 0 > "$work/rc"
  exit 0
elif grep -q 'model found: FAIL' "$work/proof.log"; then
  echo "$unit: NOT equivalent, see $work/proof.log"
  echo 1 > "$work/rc"
  exit 1
fi
tail -10 "$work/proof.out"
echo "$unit: proof failed to run (exit $rc)"
echo 3 > "$work/rc"
exit 3
