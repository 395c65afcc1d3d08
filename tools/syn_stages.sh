#!/usr/bin/env bash
# =============================================================================
# syn_stages.sh
# Worst slack into each pipeline stage of a unit
# =============================================================================
# usage: tools/syn_stages.sh UNIT OUTDIR PERIOD
set -euo pipefail

unit=$1
out=$2
period=$3
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"

case $unit in
  urn_interp)
    stages=('select=*u_lane.v_q*/D,*u_lane.m_*_q*/D'
            'linear=*u_lane.a_q*/D,*u_lane.b_q*/D,*u_lane.m2_q*/D'
            'rows=*u_lane.a3_q*/D,*u_lane.y_part_q*/D'
            'output=*u_lane.sample_o*/D') ;;
  urn_pdet)
    stages=('metrics=u_bm.*/D' 'halves=g_half*/D' 'block=u_block.*/D'
            'acs=u_acs.metric_q*/D,u_acs.older_q*/D,u_acs.context_q*/D,u_acs.latest_q*/D'
            'products=u_ted.*product_q*/D'
            'decisions=u_acs.*_o*/D,u_acs.fast_*/D'
            'ted=u_ted.ted_o*/D,u_ted.last_window_q*/D') ;;
  urn_comb)
    stages=('products=prod_q*/D'
            'tree=sum_q*/D'
            'combined=comb_o*/D,empty_o*/D,sat_o*/D') ;;
  urn_timing)
    stages=('products=diff_q*/D'
            'terms=cand_*_q*/D,i_pair_q*/D'
            'period=t_acc_q*/D,period_sel_q*/D'
            'phase=phi_q*/D,n_q*/D,nco_o*/D') ;;
  *)
    stages=() ;;
esac

URN_ROOT=$root gatesyn "$root/tools/syn_stages.tcl" "$unit" "$out" "$period" "$(nproc)" \
  "${stages[@]}" > "$out/$unit.log" 2>&1 || { tail -20 "$out/$unit.log"; exit 1; }

grep -E 'FLOW-04[016]' "$out/$unit.log" || true
cat "$out/stages.rpt"
