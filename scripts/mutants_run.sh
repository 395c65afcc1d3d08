#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh
# Apply each mutant of the table to a copy and run its catching test
# =============================================================================
# usage: scripts/mutants_run.sh TABLE BUILD_DIR
# Table columns: id, file, line, old text, new text, test, status.
# Rows whose status is "ci" run their test; "equivalent" rows are proved equal
# to the original by scripts/mutants_equiv.sh instead; "waived" rows are
# reported and skipped with their reason in the table; other rows wait for
# their unit's tests.
set -uo pipefail

table=$1
build=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"

# a runaway log of one mutant must not fill the disk
ulimit -f 1000000

killed=0
proved=0
survived=0
broken=0
while IFS=$'\t' read -r id file line old new test status; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ "$status" != "ci" ] && [ "${status%%:*}" != "equivalent" ]; then
    echo "$id: $status, not run"
    continue
  fi

  copy="$build/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | (cd "$copy" && tar xf -)

  # the drawn text, at its line or, if the file has moved, its one other place
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    matches=$(grep -nF -- "$old" "$copy/$file" | cut -d: -f1)
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id: FAIL line $file:$line is gone"
      broken=$((broken + 1))
      continue
    fi
    line=$matches
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
indent = text[line - 1][: len(text[line - 1]) - len(text[line - 1].lstrip())]
text[line - 1] = indent + new
open(path, "w").write("\n".join(text))
PY

  if [ "${status%%:*}" = "equivalent" ]; then
    if timeout "${EQUIV_TIMEOUT:-900}" "$root/scripts/mutants_equiv.sh" "$root" "$copy" "$file" \
         > "$copy/equiv.log" 2>&1; then
      echo "$id: proved equivalent"
      proved=$((proved + 1))
      rm -rf "$copy"
    else
      echo "$id: FAIL equivalence not proved (see $copy/equiv.log)"
      broken=$((broken + 1))
    fi
    continue
  fi

  # A wall-clock time-out is no kill, so every test needs its own cycle watchdog.
  if timeout "${MUTANT_TIMEOUT:-300}" make -C "$copy" "$test" BUILD="$copy/build" \
       > "$copy/run.log" 2>&1; then
    echo "$id: SURVIVED $file:$line under $test"
    survived=$((survived + 1))
  elif [ "$(tail -c 100000 "$copy/run.log" | grep -cE '^FAIL|Time: [0-9]+|watchdog')" -gt 0 ]; then
    echo "$id: killed by $test"
    killed=$((killed + 1))
    rm -rf "$copy"
  else
    echo "$id: FAIL no test verdict in the log (build error or time-out is no kill)"
    broken=$((broken + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $broken without a verdict"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
