#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh
# Line, branch and cover-point coverage of unit and top tests
# =============================================================================
#
# Usage: run_coverage.sh BUILD_DIR [UNIT ...]
#
# Every unit testbench is built and run in Verilator with line and user
# coverage. The top-level testbench is built once per build and runs every
# test of COV_TOP_TESTS on the builds of COV_TOP_BUILDS. The results are
# merged and a per-file table and the cover points of every instance are
# written. A run that does not build or fails makes the script exit 1, except
# a run that the known-issues list names.

set -u

ROOT=${URN_ROOT:?URN_ROOT is not set}
OUT=${1:?build folder}
shift
SEED=${COV_SEED:-1}
JOBS=${COV_JOBS:-$(nproc)}
TOP_TB=${COV_TOP:-1}
TOP_TESTS=${COV_TOP_TESTS:-smoke}
TOP_BUILDS=${COV_TOP_BUILDS:-urn_tdmr3 urn_tdmr2}
KNOWN=${COV_KNOWN:-$ROOT/dv/tests/known_issues.txt}

mkdir -p "$OUT"
if [ $# -gt 0 ]; then
  UNITS="$*"
  TOP_TB=0
else
  # COV_UNITS set and empty leaves the unit testbenches out
  UNITS=${COV_UNITS-$(cd "$ROOT/dv/unit" && ls -d */ | tr -d /)}
fi

# One C++ compile per unit model, because the units are started JOBS at once.
VFLAGS=(--binary --timing -O1 -j 1 -Wno-fatal -Wno-lint -Wno-style
        --coverage-line --coverage-user
        --x-assign unique --x-initial unique --assert
        -LDFLAGS -lm)

# Top-level models: the per-cycle code and the runtime are optimized, the
# one-time code is not. The model's C++ is split into one group per compile
# job, because a single group leaves one compiler on some 56 MB of source.
TOP_CXX_FAST=${COV_TOP_CXX_FAST:--O1}
TOP_CXX_SLOW=${COV_TOP_CXX_SLOW:--O0}
TOP_BUILD_JOBS=${COV_TOP_BUILD_JOBS:-$(( JOBS >= 4 ? JOBS / 2 : 1 ))}
TOP_MAKEFLAGS=(--build-jobs "$TOP_BUILD_JOBS" --output-groups "$TOP_BUILD_JOBS"
               -MAKEFLAGS "OPT_FAST=$TOP_CXX_FAST" -MAKEFLAGS "OPT_SLOW=$TOP_CXX_SLOW"
               -MAKEFLAGS "OPT_GLOBAL=$TOP_CXX_FAST")

VLT_INC="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
CINC="-I$ROOT/dv/model -I$ROOT/dv/gen -I$ROOT/dv/tb"
STATUS="$OUT/status.txt"
: > "$STATUS"
: > "$OUT/times.txt"

# waits until fewer than JOBS runs are in flight
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
}

# ---------------------------------------------------------------------------
# Build one testbench
# ---------------------------------------------------------------------------

# C models are compiled as C, because the testbench build compiles as C++.
build_one() {
  local name=$1 top=$2 dir=$3 csrc=$4
  shift 4
  local log="$dir/build.log"
  local objs=() src obj
  mkdir -p "$dir/c"
  : > "$log"
  for src in $csrc; do
    obj="$dir/c/$(basename "${src%.c}").o"
    if ! gcc -std=gnu11 -O1 -fPIC -I"$VLT_INC" -I"$(dirname "$src")" $CINC \
         -c "$src" -o "$obj" >> "$log" 2>&1; then
      return 1
    fi
    objs+=("$obj")
  done
  verilator "${VFLAGS[@]}" --top-module "$top" --Mdir "$dir/obj" "$@" "${objs[@]}" \
    >> "$log" 2>&1
}

# ---------------------------------------------------------------------------
# Run one testbench in a folder of its own, so that it writes its own data
# ---------------------------------------------------------------------------

run_one() {
  local name=$1 exe=$2 dir=$3 plusargs=$4 listed=${5:-0}
  local start end
  mkdir -p "$dir"
  rm -f "$dir/coverage.dat"
  start=$(date +%s)
  (cd "$dir" && timeout "${COV_TIMEOUT:-1800}" "$exe" \
     +verilator+seed+"$SEED" +verilator+rand+reset+2 +verilator+error+limit+1000 \
     $plusargs > "$dir/sim.log" 2>&1)
  local rc=$?
  end=$(date +%s)
  echo "$name $((end - start)) s" >> "$OUT/times.txt"
  # a failing test stops on its fatal call, and its data is lost
  if [ "$listed" = 1 ] && grep -qE '^FAIL' "$dir/sim.log"; then
    echo "$name KNOWN_ISSUE"
  elif [ ! -f "$dir/coverage.dat" ]; then
    echo "$name RUN_FAIL_NO_DATA"
  # Verilator checks the concurrent assertions once at time 0, before the
  # reset has reached any register, so only failures after time 0 count.
  elif grep 'Assertion failed' "$dir/sim.log" | grep -qv '^\[0\] '; then
    echo "$name ASSERT_FAIL"
  elif grep -qE '^PASS' "$dir/sim.log" && [ "$rc" -eq 0 ]; then
    echo "$name PASS"
  elif [ "$rc" -ne 0 ]; then
    echo "$name RUN_FAIL"
  else
    echo "$name NO_PASS_LINE"
  fi
}

# ---------------------------------------------------------------------------
# Unit testbenches
# ---------------------------------------------------------------------------

unit() {
  local t=$1 f=$2 csrc
  mkdir -p "$OUT/unit/$t"
  grep -vE '\.c[[:space:]]*$' "$f" > "$OUT/unit/$t/files.f"
  csrc="$(ls "$ROOT/dv/unit/$t"/*.c 2>/dev/null) \
        $(grep -E '^[^/].*\.c[[:space:]]*$' "$f" | sed "s|\${URN_ROOT}|$ROOT|g")"
  if ! build_one "$t" "tb_$t" "$OUT/unit/$t" "$csrc" -f "$OUT/unit/$t/files.f"; then
    echo "$t BUILD_FAIL"
    return
  fi
  # a unit run that fails only here is listed with the build name "coverage"
  local listed=0
  if [ -f "$KNOWN" ] && grep -qE "^$t[[:space:]]+coverage([[:space:]]|$)" "$KNOWN"; then
    listed=1
  fi
  run_one "$t" "$OUT/unit/$t/obj/Vtb_$t" "$OUT/unit/$t" "${COV_PLUSARGS:-}" "$listed"
}

# ---------------------------------------------------------------------------
# Top-level models first, because their builds take longest
# ---------------------------------------------------------------------------

# The top level needs the time-zero edge of its reset, because the reset
# synchronizer otherwise starts released with random flops.
start_all=$(date +%s)
top_builds=()
if [ "$TOP_TB" = 1 ]; then
  csrc="$(ls "$ROOT"/dv/model/*.c) $ROOT/dv/gen/urn_gen.c $ROOT/dv/gen/urn_solve.c $ROOT/dv/tb/urn_prog.c"
  for build in $TOP_BUILDS; do
    throttle
    (
      start=$(date +%s)
      rm -f "$OUT/top/$build/obj/Vtb_top"
      if build_one "top_$build" tb_top "$OUT/top/$build" "$csrc" \
           -f "$ROOT/dv/tb/${build}_tb.f" --x-initial-edge "${TOP_MAKEFLAGS[@]}"; then
        echo "build_$build $(( $(date +%s) - start )) s" >> "$OUT/times.txt"
      else
        echo "top_$build BUILD_FAIL" >> "$STATUS"
      fi
    ) &
    top_builds+=($!)
  done
fi

# ---------------------------------------------------------------------------
# Unit testbenches in the slots left over
# ---------------------------------------------------------------------------

for t in $UNITS; do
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
  throttle
  unit "$t" "$f" >> "$STATUS" &
done

# ---------------------------------------------------------------------------
# Every listed test on each top-level model
# ---------------------------------------------------------------------------

for pid in "${top_builds[@]}"; do
  wait "$pid" 2> /dev/null
done
if [ "$TOP_TB" = 1 ]; then
  for build in $TOP_BUILDS; do
    exe="$OUT/top/$build/obj/Vtb_top"
    [ -x "$exe" ] || continue
    for t in $TOP_TESTS; do
      listed=0
      if [ -f "$KNOWN" ] && grep -qE "^$t[[:space:]]+$build([[:space:]]|$)" "$KNOWN"; then
        listed=1
      fi
      throttle
      run_one "top_${build}_$t" "$exe" "$OUT/top/$build/$t" \
        "+URN_TEST=$t +URN_SEED=$SEED" "$listed" >> "$STATUS" &
    done
  done
fi
wait
echo "all $(( $(date +%s) - start_all )) s" >> "$OUT/times.txt"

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
sort -k2 -n -r "$OUT/times.txt" | head -5
exit "$rc"
