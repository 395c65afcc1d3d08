#!/usr/bin/env bash
# =============================================================================
# syn_check.sh
# Whole-build estimate against its allowed miss
# =============================================================================
# usage: tools/syn_check.sh OUTDIR TOP LIMIT_PS
set -euo pipefail

top=$2
limit=$3
log=$1/$top/$top.syn.log

test -f "$log" || { echo "FAIL $top: no synthesis log $log"; exit 1; }

# FLOW-040 gives the layout-aware estimate of the whole build
line=$(grep -m1 '\[FLOW-040\]' "$log" || true)
test -n "$line" || { echo "FAIL $top: no FLOW-040 estimate in $log"; exit 1; }

if [[ $line =~ missed\ by\ ([0-9]+)\ ps ]]; then
  miss=${BASH_REMATCH[1]}
elif [[ $line =~ (is\ met|meets) ]]; then
  miss=0
else
  echo "FAIL $top: estimate not read from: $line"
  exit 1
fi

if (( miss > limit )); then
  echo "FAIL $top: clock missed by $miss ps, limit $limit ps"
  exit 1
fi
echo "PASS $top: clock missed by $miss ps, limit $limit ps"
