#!/bin/sh
# =============================================================================
# run_top.sh
# Every top-level test run against the known-issues list
# =============================================================================
#
# Usage: run_top.sh MAKEFILE BUILD JOBS KNOWN_ISSUES "TESTS" "BUILDS"
#
# A run passes when its log has a PASS line and the simulator exited with 0.
# It fails when it ran to a verdict (a FAIL line, or PASS with a nonzero exit
# from an assertion). A run with no verdict line did not run (build error,
# crash, missing file) and fails the target even when it is listed.

makefile=$1
build=$2
jobs=$3
known=$4
tests=$5
builds=$6

status_dir=$build/top/status
mkdir -p "$status_dir"
rm -f "$status_dir"/*.rc

# one run per test and build, up to JOBS at once
for t in $tests; do
  for b in $builds; do
    echo "$t $b"
  done
done | xargs -P "$jobs" -n 2 sh -c '
  make --no-print-directory -f "$0" "test-top-$2-$3" BUILD="$1" > /dev/null 2>&1
  echo $? > "$1/top/status/$2-$3.rc"
' "$makefile" "$build"

# verdicts
pass=0
fail=0
known_fail=0
now_passes=0
not_run=0
for t in $tests; do
  for b in $builds; do
    log=$build/top/$b/$t/sim.log
    rc=$(cat "$status_dir/$t-$b.rc" 2> /dev/null || echo 1)
    listed=0
    if [ -f "$known" ] && grep -qE "^$t[[:space:]]+$b([[:space:]]|$)" "$known"; then
      listed=1
    fi
    if [ -f "$log" ] && grep -qE '^PASS' "$log" && [ "$rc" -eq 0 ]; then
      verdict=pass
    elif [ -f "$log" ] && grep -qE '^(PASS|FAIL)' "$log"; then
      verdict=fail
    else
      verdict=norun
    fi
    case "$verdict.$listed" in
      pass.0)  pass=$((pass + 1));             echo "PASS        $t $b" ;;
      pass.1)  now_passes=$((now_passes + 1)); echo "NOW PASSES  $t $b (listed as a known issue)" ;;
      fail.0)  fail=$((fail + 1));             echo "FAIL        $t $b" ;;
      fail.1)  known_fail=$((known_fail + 1)); echo "KNOWN ISSUE $t $b" ;;
      *)       not_run=$((not_run + 1));       echo "NOT RUN     $t $b (no verdict in the log)" ;;
    esac
  done
done

echo "$pass passed, $now_passes now pass, $known_fail known issues, $fail failed, $not_run did not run"
test $((fail + not_run)) -eq 0
