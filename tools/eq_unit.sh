#!/usr/bin/env bash
# =============================================================================
# eq_unit.sh
# Prove one unit's routed netlist equal to its RTL
# =============================================================================
# usage: tools/eq_unit.sh UNIT OUTDIR
#   OUTDIR holds the unit's layout from tools/pnr_unit.sh
set -euo pipefail

unit=$1
work=$(cd "$2/$unit" && pwd -P)
results=$work/results/asap7/$unit/base
eq=$work/eq
budget=${EQ_BUDGET_S:-2400}

test -f "$results/6_final.v" || { echo "$unit: no routed netlist"; exit 1; }
rm -rf "$eq"
mkdir -p "$eq"
start=$(date +%s)

# reference from the same variables as the synthesis
(
  set +u
  # shellcheck disable=SC1091
  source "$work/objects/asap7/$unit/base/vars.sh"
  cd "$work/syn"
  gatesyn --orfs -ref "$eq/ref.v" > "$eq/ref.log" 2>&1
) || { tail -20 "$eq/ref.log"; exit 1; }

cp "$results/6_final.v" "$eq/net.v"

# cell libraries of the slow corner and the macros
libs=$(set +u; source "$work/objects/asap7/$unit/base/vars.sh"; echo "$WC_LIB_FILES")
{
  echo "input_paths:"
  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"
  echo "  - ['eq/net.v', 'eq/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " $libs | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['syn/stages']"
  echo "budget_wall_s: $budget"
  echo "report_json: 'eq/report.json'"
  echo "log_file: 'eq/eq.log'"
} > "$work/eq_job.yaml"

cd "$work"
set +e
eqcheck --config eq_job.yaml > "$eq/run.log" 2>&1
rc=$?
set -e
case $rc in
  0) echo "$unit: equivalent" ;;
  1) echo "$unit: NOT equivalent" ;;
  2) echo "$unit: no answer within ${budget} s" ;;
  *) echo "$unit: check refused or failed (exit $rc)"; tail -10 "$eq/run.log" ;;
esac
echo "$(( $(date +%s) - start ))" > "$eq/time"
echo "$rc" > "$eq/rc"
exit $rc
