#!/usr/bin/env bash
# =============================================================================
# eq_rtl.sh
# Prove one unit of two source trees equal
# =============================================================================
# usage: tools/eq_rtl.sh UNIT GOLDEN_ROOT CANDIDATE_ROOT OUTDIR
#   The golden tree's RTL is the reference, and the candidate tree's RTL is
#   synthesized as by tools/syn_unit.sh and proved against it.
set -euo pipefail

unit=$1
golden=$(cd "$2" && pwd -P)
candidate=$(cd "$3" && pwd -P)
out=$4
root=$(cd "$(dirname "$0")/.." && pwd)
lib=${ASAP7_LIB_DIR:-/opt/orfs/flow/platforms/asap7/lib/NLDM}
budget=${EQ_BUDGET_S:-3600}

rm -rf "$out"
mkdir -p "$out/golden" "$out/candidate"
work=$(cd "$out" && pwd -P)

# shellcheck source=tools/eq_sources.sh
. "$root/tools/eq_sources.sh"

macros=(fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64)
macro_libs=()
boxes=()
for m in "${macros[@]}"; do
  macro_libs+=(--lib "$lib/$m.lib")
  boxes+=(--blackbox "$m")
done

# -----------------------------------------------------------------------------
# Reference of the golden tree
# -----------------------------------------------------------------------------

# shellcheck disable=SC2046
gatesyn ref --top "$unit" "${macro_libs[@]}" "${boxes[@]}" -I"$golden/rtl" \
  --findings "$work/golden/findings.txt" -o "$work/golden/ref.v" \
  $(sources "$golden") > "$work/golden/ref.log" 2>&1 \
  || { tail -20 "$work/golden/ref.log"; exit 1; }

# -----------------------------------------------------------------------------
# Netlist of the candidate tree, with its inner stages as hints
# -----------------------------------------------------------------------------

# shellcheck disable=SC2046
"$root/tools/syn_unit.sh" "$unit" "$work/candidate" --stages "$work/candidate/stages" \
  -I"$candidate/rtl" $(sources "$candidate")
cp "$work/candidate/$unit.syn.v" "$work/candidate/net.v"

# Where a unit was split into modules, the candidate's names inside the
# instances of EQ_FLATTEN lose the instance prefix, so that its registers
# pair by name with the golden's. A name that would meet one already in the
# file keeps its prefix. Names only guide the search.
for inst in ${EQ_FLATTEN:-}; do
  python3 - "$inst" "$work/candidate/net.v" "$work/candidate/stages"/*.v <<'EOF'
import re
import sys

prefix = "\\" + sys.argv[1] + "."
for path in sys.argv[2:]:
    text = open(path).read()
    plain = set(re.findall(r"(?<![\\\w$.\[])([A-Za-z_][\w$]*)", text))
    escaped = set(re.findall(r"\\(\S+)", text))
    taken = plain | escaped

    def strip(match):
        rest = match.group(1)
        return "\\" + rest if rest not in taken else match.group(0)

    text = re.sub(re.escape(prefix) + r"(\S+)", strip, text)
    open(path, "w").write(text)
EOF
done

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

libs=()
for f in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz \
         INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
         SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib/asap7sc7p5t_$f")
done
for m in "${macros[@]}"; do
  libs+=("$lib/$m.lib")
done

{
  echo "input_paths:"
  echo "  - ['golden/ref.v', 'golden/ref.v.boxes']"
  echo "  - ['candidate/net.v', 'golden/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['candidate/stages']"
  echo "threads: ${EQ_THREADS:-$(nproc)}"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eq.log'"
} > "$work/eq_job.yaml"

cd "$work"
set +e
eqcheck --config eq_job.yaml > run.log 2>&1
rc=$?
set -e
grep -E 'Verdict' run.log | tail -1 || true
case $rc in
  0) echo "$unit: equivalent" ;;
  1) echo "$unit: NOT equivalent" ;;
  2) echo "$unit: no answer within ${budget} s" ;;
  *) echo "$unit: check refused or failed (exit $rc)"; tail -10 run.log ;;
esac
echo "$rc" > rc
exit $rc
