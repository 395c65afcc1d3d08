#!/usr/bin/env bash
# =============================================================================
# run_formal.sh
# Stages the sources and runs every SymbiYosys proof
# =============================================================================
#
# Usage: run_formal.sh BUILD_DIR [PROOF ...]
# PROOF names one run (inreg, regs, obuf_control, obuf_order), and every run
# is made when none is named.
# The output buffer is staged with a FIFO depth of eight, so its FIFO maps to
# flops and the proofs stay small. Every other source is copied unchanged.
# A proof that fails, times out or stays undecided fails the run.

set -u

ROOT=${URN_ROOT:?URN_ROOT is not set}
OUT=${1:?build folder}
shift
ONLY="$*"
RTL="urn_tdmr_pkg.sv urn_assert.svh urn_inreg.sv urn_zone.sv urn_regs_event.sv urn_regs_coef.sv
     urn_regs.sv urn_ram_1r1w.sv urn_obuf_pack.sv"

rm -rf "$OUT"
mkdir -p "$OUT/src"
for f in $RTL; do
  cp "$ROOT/rtl/$f" "$OUT/src/" || exit 1
done
cp "$ROOT"/dv/formal/*.sv "$ROOT"/dv/formal/*.sby "$OUT/src/" || exit 1
cp "$ROOT"/dv/formal/*.sby "$OUT/" || exit 1

sed 's/^\(  localparam int unsigned DEPTH *= \)128;/\18;/' "$ROOT/rtl/urn_obuf.sv" \
  > "$OUT/src/urn_obuf.sv"
if ! grep -qE '^  localparam int unsigned DEPTH *= 8;' "$OUT/src/urn_obuf.sv"; then
  echo "FAIL formal: FIFO depth declaration not found in urn_obuf.sv"
  exit 1
fi

# ---------------------------------------------------------------------------
# Proofs, one after the other
# ---------------------------------------------------------------------------

status=0
runs=0
: > "$OUT/summary.txt"
for proof in "inreg" "regs" "obuf control" "obuf order"; do
  set -- $proof
  name=${1}${2:+_$2}
  if [ -n "$ONLY" ] && ! echo " $ONLY " | grep -q " $name "; then
    continue
  fi
  runs=$((runs + 1))
  start=$(date +%s)
  (cd "$OUT" && sby -f "$1.sby" ${2:-} > "$name.log" 2>&1)
  rc=$?
  seconds=$(( $(date +%s) - start ))
  verdict=$(grep -oE 'DONE \([A-Z]+' "$OUT/$name.log" | tail -1 | sed 's/DONE (//')
  if [ $rc -eq 0 ] && [ "$verdict" = "PASS" ]; then
    line="PASS $name (${seconds} s)"
  else
    line="FAIL $name: ${verdict:-no result}, rc $rc (${seconds} s), see $OUT/$name.log"
    grep -E 'failed assertion|ERROR' "$OUT/$name.log" | head -5
    status=1
  fi
  echo "$line" | tee -a "$OUT/summary.txt"
done

if [ $runs -eq 0 ]; then
  echo "FAIL formal: no proof named $ONLY" | tee -a "$OUT/summary.txt"
  status=1
fi

exit $status
