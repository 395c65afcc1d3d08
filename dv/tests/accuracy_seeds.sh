#!/bin/sh
# =============================================================================
# accuracy_seeds.sh
# Accuracy test at several seeds, largest gap per rate
# =============================================================================
#
# Usage: accuracy_seeds.sh MAKEFILE BUILD JOBS "SEEDS" "BUILDS"
#
# Each seed runs in a build folder of its own, BUILD/seedN, so runs of one
# build at different seeds can go in parallel.

makefile=$1
build=$2
jobs=$3
seeds=$4
builds=$5

for s in $seeds; do
  for b in $builds; do
    echo "$s $b"
  done
done | xargs -P "$jobs" -n 2 sh -c '
  make --no-print-directory -f "$0" "test-top-accuracy-$3" BUILD="$1/seed$2" SIM_SEED="$2" \
    > /dev/null 2>&1
  echo $? > "$1/seed$2/accuracy-$3.rc"
' "$makefile" "$build"

# gaps by rate over every setting of a run
status=0
printf "%-10s %-6s %-6s %12s %8s\n" build seed result "rate" "largest gap (dB)"
for b in $builds; do
  for s in $seeds; do
    log=$build/seed$s/top/$b/accuracy/sim.log
    if [ -f "$log" ] && grep -qE '^PASS' "$log"; then
      result=pass
    elif [ -f "$log" ] && grep -qE '^FAIL' "$log"; then
      result=fail
      status=1
    else
      result=norun
      status=1
    fi
    if [ -f "$log" ]; then
      grep -E '^ACCURACY +[0-9]+%' "$log" | awk -v b="$b" -v s="$s" -v res="$result" '
        { gap[$2] = ($2 in gap && gap[$2] > $6) ? gap[$2] : $6; order[$2] = NR }
        END { for (r in gap) printf "%-10s %-6s %-6s %12s %8.2f\n", b, s, res, r, gap[r] }
      ' | sort -k4,4n
    else
      printf "%-10s %-6s %-6s\n" "$b" "$s" "$result"
    fi
  done
done

# largest over the seeds
echo
printf "%-10s %12s %8s\n" build rate "largest gap over seeds $seeds (dB)"
for b in $builds; do
  for s in $seeds; do
    log=$build/seed$s/top/$b/accuracy/sim.log
    [ -f "$log" ] && grep -E '^ACCURACY +[0-9]+%' "$log"
  done | awk -v b="$b" '
    { gap[$2] = ($2 in gap && gap[$2] > $6) ? gap[$2] : $6 }
    END { for (r in gap) printf "%-10s %12s %8.2f\n", b, r, gap[r] }
  ' | sort -k2,2n
done
exit $status
