#!/usr/bin/env bash
# =============================================================================
# pnr_unit.sh
# Synthesize, place and route one unit
# =============================================================================
# usage: tools/pnr_unit.sh UNIT OUTDIR [STAGE [NAME=VALUE ...]]
#   STAGE is a target of the flow: finish (the default), route or grt, and
#   NAME=VALUE sets a variable of the flow for a trial
set -euo pipefail

unit=$1
out=$2
stage=${3:-finish}
shift $(( $# < 3 ? $# : 3 ))

root=$(cd "$(dirname "$0")/.." && pwd)
config=$root/syn/pnr/config.mk
work=$out/$unit
results=$work/results/asap7/$unit/base
syn=$work/syn

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export OPENROAD_EXE=${OPENROAD_EXE:-$(command -v laypnr)}
export PNR_TOOL=laypnr
export NUM_CORES=${PNR_CORES:-2}
export TMPDIR=/tmp

# A parallel or keep-going call of the project's make must not reach the
# flow's own make, which then stops after the floorplan without an error.
unset MAKEFLAGS MFLAGS MAKELEVEL

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config"
      UNIT="$unit" WORK_HOME="$work" "$@")

rm -rf "$work"
mkdir -p "$syn"
start=$(date +%s)

# -----------------------------------------------------------------------------
# Synthesis from the flow's variables
# -----------------------------------------------------------------------------

PRESERVE_PATHS=1 "${flow[@]}" vars > "$syn/vars.log" 2>&1
(
  set +u
  # shellcheck disable=SC1091
  source "$work/objects/asap7/$unit/base/vars.sh"
  export RESULTS_DIR=$syn REPORTS_DIR=$syn
  export SYNTH_GATESYN_STAGES=$syn/stages
  cd "$syn"
  gatesyn --orfs > "$syn/synth.log" 2>&1
) || { tail -20 "$syn/synth.log"; exit 1; }
grep -E 'FLOW-04[0-9]|ERROR' "$syn/synth.log" || true
synthesis=$(( $(date +%s) - start ))
echo "$unit: synthesis $synthesis s"

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

case $stage in
  finish) target=$results/6_final.v ;;
  route)  target=$results/5_route.odb ;;
  grt)    target=$results/5_1_grt.odb ;;
  *)      echo "unknown stage $stage"; exit 1 ;;
esac

"${flow[@]}" SYNTH_NETLIST_FILES="$syn/1_2_yosys.v" "$target" > "$work/flow.log" 2>&1 \
  || { tail -30 "$work/flow.log"; exit 1; }
echo "$stage" > "$work/stage"
total=$(( $(date +%s) - start ))
printf 'synthesis %d\nlayout %d\n' "$synthesis" "$(( total - synthesis ))" > "$work/time"
echo "$unit: layout to $stage $total s"
