#!/usr/bin/env bash
# =============================================================================
# syn_unit.sh
# Synthesize and time one unit at the slow corner
# =============================================================================
# usage: tools/syn_unit.sh TOP OUTDIR [-G NAME=VALUE ...] FILE...
set -euo pipefail

top=$1
out=$2
shift 2

root=$(cd "$(dirname "$0")/.." && pwd)
lib=${ASAP7_LIB_DIR:-/opt/orfs/flow/platforms/asap7/lib/NLDM}
mkdir -p "$out"

# slow corner, regular threshold, the flow's dont-use list
libs=()
for f in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz \
         INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
         SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib/asap7sc7p5t_$f")
done
for m in fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64; do
  libs+=(--lib "$lib/$m.lib")
done

gatesyn --top "$top" "${libs[@]}" \
  --sdc "$root/syn/urn_tdmr.sdc" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' \
  --blackbox fakeram7_256x32 --blackbox fakeram7_2048x39 --blackbox fakeregfile_128x64 \
  --same-polarity --threads "$(nproc)" \
  -o "$out/$top.syn.v" "$@" > "$out/$top.syn.log" 2>&1 || { tail -20 "$out/$top.syn.log"; exit 1; }

grep -E 'FLOW-04[0-9]|Error|error' "$out/$top.syn.log" || true
