#!/usr/bin/env bash
# =============================================================================
# syn_top.sh
# Synthesize and time whole builds at the slow corner
# =============================================================================
# usage: [SYN_THREADS=N] tools/syn_top.sh OUTDIR TOP...
set -euo pipefail

out=$1
shift

root=$(cd "$(dirname "$0")/.." && pwd)
export URN_ROOT=${URN_ROOT:-$root}

for top in "$@"; do
  dir=$out/$top
  mkdir -p "$dir"
  echo "== $top"

  gatesyn "$root/tools/syn_top.tcl" "$top" "$dir" "${SYN_THREADS:-$(nproc)}" \
    > "$dir/$top.syn.log" 2>&1 || { tail -20 "$dir/$top.syn.log"; exit 1; }

  grep -E 'FLOW-04[026]|Error' "$dir/$top.syn.log" || true
  grep -E '^(cells|registers|area|worst slack|cpu|peak memory) ' "$dir/results.rpt"
  cat "$dir/units.rpt"
done
