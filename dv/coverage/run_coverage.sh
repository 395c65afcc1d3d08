#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh
# Line and branch coverage of the unit testbenches
# =============================================================================
#
# Usage: run_coverage.sh BUILD_DIR [TEST ...]
# Every unit testbench is built and run in Verilator with line, branch and
# user coverage, the results are merged and a per-file table is written.
# A test that does not build or fails is listed and makes the script exit 1.

set -u

ROOT=${URN_ROOT:?URN_ROOT is not set}
OUT=${1:?build folder}
shift
SEED=${COV_SEED:-1}
JOBS=${COV_JOBS:-2}
TOP_TB=${COV_TOP:-1}

mkdir -p "$OUT"
if [ $# -gt 0 ]; then
  TESTS="$*"
else
  TESTS=$(cd "$ROOT/dv/unit" && ls -d */ | tr -d /)
fi

VFLAGS=(--binary --timing -O1 -j "$JOBS" -Wno-fatal -Wno-lint -Wno-style
        --coverage-line --coverage-user
        --x-assign unique --x-initial unique --assert
        -LDFLAGS -lm)

# ---------------------------------------------------------------------------
# Build and run one testbench
# ---------------------------------------------------------------------------

# C models are compiled as C, because the testbench build compiles as C++.
run_one() {
  local name=$1 top=$2 dir=$3 csrc=$4
  shift 4
  local log="$dir/build.log"
  local objs=() src obj
  mkdir -p "$dir/c"
  rm -f "$dir/coverage.dat"
  : > "$log"
  for src in $csrc; do
    obj="$dir/c/$(basename "${src%.c}").o"
    if ! gcc -std=gnu11 -O1 -fPIC -I"$VLT_INC" -I"$(dirname "$src")" $CINC \
         -c "$src" -o "$obj" >> "$log" 2>&1; then
      echo "$name BUILD_FAIL"
      return
    fi
    objs+=("$obj")
  done
  if ! verilator "${VFLAGS[@]}" --top-module "$top" --Mdir "$dir/obj" "$@" "${objs[@]}" \
       >> "$log" 2>&1; then
    echo "$name BUILD_FAIL"
    return
  fi
  if ! (cd "$dir" && timeout "${COV_TIMEOUT:-420}" "./obj/V$top" \
        +verilator+seed+"$SEED" +verilator+rand+reset+2 +verilator+error+limit+1000 \
        ${COV_PLUSARGS:-} \
        > "$dir/sim.log" 2>&1); then
    if [ -f "$dir/coverage.dat" ]; then
      echo "$name RUN_FAIL"
    else
      echo "$name RUN_FAIL_NO_DATA"
    fi
    return
  fi
  if grep -qE '^PASS' "$dir/sim.log"; then
    echo "$name PASS"
  else
    echo "$name NO_PASS_LINE"
  fi
}

VLT_INC="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
CINC="-I$ROOT/dv/model -I$ROOT/dv/gen -I$ROOT/dv/tb"
STATUS="$OUT/status.txt"
: > "$STATUS"

for t in $TESTS; do
  f="$ROOT/dv/unit/$t/files.f"
  if [ ! -f "$f" ]; then
    echo "$t NO_FILELIST" >> "$STATUS"
    continue
  fi
  # a test whose file list names no RTL checks only the C model
  if ! grep -q '/rtl/' "$f"; then
    echo "$t NO_RTL" >> "$STATUS"
    continue
  fi

  # C sources named in the file list are taken out and built as C
  mkdir -p "$OUT/unit/$t"
  grep -vE '\.c[[:space:]]*$' "$f" > "$OUT/unit/$t/files.f"
  csrc="$(ls "$ROOT/dv/unit/$t"/*.c 2>/dev/null) \
        $(grep -E '^[^/].*\.c[[:space:]]*$' "$f" | sed "s|\${URN_ROOT}|$ROOT|g")"
  run_one "$t" "tb_$t" "$OUT/unit/$t" "$csrc" -f "$OUT/unit/$t/files.f" >> "$STATUS" &
done

# The top level needs the time-zero edge of its reset, because the reset
# synchronizer otherwise starts released with random flops.
if [ "$TOP_TB" = 1 ] && [ $# -eq 0 ]; then
  csrc="$(ls "$ROOT"/dv/model/*.c) $ROOT/dv/gen/urn_gen.c $ROOT/dv/gen/urn_solve.c $ROOT/dv/tb/urn_prog.c"
  for build in urn_tdmr3 urn_tdmr2; do
    COV_PLUSARGS="+URN_TEST=${COV_TOP_TEST:-smoke} +URN_SEED=$SEED" \
      run_one "top_$build" tb_top "$OUT/top/$build" "$csrc" -f "$ROOT/dv/tb/${build}_tb.f" \
      --x-initial-edge >> "$STATUS" &
  done
fi
wait

sort -o "$STATUS" "$STATUS"
cat "$STATUS"

# ---------------------------------------------------------------------------
# Merge and report
# ---------------------------------------------------------------------------

dats=$(find "$OUT" -name coverage.dat | sort)
if [ -z "$dats" ]; then
  echo "FAIL no coverage data"
  exit 1
fi
verilator_coverage --write "$OUT/merged.dat" $dats > /dev/null
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat" > /dev/null
rm -rf "$OUT/annotated"
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" > /dev/null

python3 "$ROOT/dv/coverage/cov_report.py" --info "$OUT/merged.info" \
  --root "$ROOT" --exclude "$ROOT/dv/coverage/exclusions.txt" \
  --status "$STATUS" --dat "$OUT/merged.dat" --target 90 | tee "$OUT/report.txt"
rc=${PIPESTATUS[0]}
exit "$rc"
