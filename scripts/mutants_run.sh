#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh
# Apply each mutant of the table to a copy and run its catching test
# =============================================================================
# usage: scripts/mutants_run.sh TABLE BUILD_DIR [locate]
# Table columns: id, file, line, old text, new text, test, status.
# Rows whose status is "ci" run their test; "equivalent" rows are proved equal
# to the original by scripts/mutants_equiv.sh instead; "waived" rows are
# reported and skipped with their reason in the table; other rows wait for
# their unit's tests. The log of a killed row is kept as BUILD_DIR/ID.log.
# With "locate", every row's old text is only looked up in the present
# sources, and a row that does not locate fails.
set -uo pipefail

table=$1
build=$2
mode=${3:-run}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"

case "$mode" in
  run|locate) ;;
  *) echo "mutants_run.sh: unknown mode $mode" >&2; exit 2 ;;
esac

# a runaway log of one mutant must not fill the disk
ulimit -f 1000000

# Old text is found with every blank ignored, so a reformatted file still
# locates. The recorded line wins; otherwise the text must occur exactly once.
# A match may span lines or sit inside a line, but never inside a word.
read -r -d '' mutate_py <<'PY'
import re
import sys

mode, path, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
try:
    text = open(path).read()
except OSError:
    print("file is gone")
    sys.exit(1)

# non-blank characters and their offsets in the file
offsets = [i for i, c in enumerate(text) if not c.isspace()]
flat = "".join(text[i] for i in offsets)
key = "".join(old.split())
if not key:
    print("old text is empty")
    sys.exit(1)

word = re.compile(r"[A-Za-z0-9_$]")
hits = []
pos = flat.find(key)
while pos >= 0:
    start = offsets[pos]
    end = offsets[pos + len(key) - 1] + 1
    cut_before = word.match(key[0]) and start > 0 and word.match(text[start - 1])
    cut_after = word.match(key[-1]) and end < len(text) and word.match(text[end])
    if not cut_before and not cut_after:
        hits.append((start, end))
    pos = flat.find(key, pos + 1)

def line_of(offset):
    return text.count("\n", 0, offset) + 1

at_line = [h for h in hits if line_of(h[0]) == line]
if len(at_line) == 1:
    start, end = at_line[0]
elif len(hits) == 1:
    start, end = hits[0]
elif not hits:
    print("old text matches no line")
    sys.exit(1)
else:
    lines = ", ".join(str(line_of(h[0])) for h in hits)
    print(f"old text matches {len(hits)} places (lines {lines}), none at line {line}")
    sys.exit(1)

if mode == "apply":
    open(path, "w").write(text[:start] + new + text[end:])
print(line_of(start))
PY

# A failed test shows a FAIL line, a failed assertion's time or the cycle
# watchdog. Make prints only the tail of a failed simulation, so the full
# simulation logs are searched too, and the first verdict line is printed.
verdict() {
  local log
  for log in "$1/run.log" $(find "$1/build" -name sim.log 2> /dev/null); do
    if grep -m 1 -E '^FAIL|Time: [0-9]+|watchdog' "$log"; then
      return 0
    fi
  done
  return 1
}

killed=0
proved=0
survived=0
broken=0
located=0
while IFS=$'\t' read -r id file line old new test status; do
  case "$id" in ''|'#'*|id) continue ;; esac

  if [ "$mode" = "locate" ]; then
    if found=$(python3 -c "$mutate_py" locate "$root/$file" "$line" "$old" "$new"); then
      if [ "$found" = "$line" ]; then
        echo "$id: located $file:$line"
      else
        echo "$id: located $file:$found (recorded $line)"
      fi
      located=$((located + 1))
    else
      echo "$id: FAIL $file:$line, $found"
      broken=$((broken + 1))
    fi
    continue
  fi

  if [ "$status" != "ci" ] && [ "${status%%:*}" != "equivalent" ]; then
    echo "$id: $status, not run"
    continue
  fi

  copy="$build/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | (cd "$copy" && tar xf -)

  if ! found=$(python3 -c "$mutate_py" apply "$copy/$file" "$line" "$old" "$new"); then
    echo "$id: FAIL $file:$line, $found"
    broken=$((broken + 1))
    continue
  fi
  line=$found

  # the register that the mutated line assigns is left unpaired
  if [ "${status%%:*}" = "equivalent" ]; then
    target=$(printf '%s\n' "$old" | sed -nE 's/^[[:space:]]*([A-Za-z_][A-Za-z0-9_]*_[qd])[^=]*<?=.*/\1/p')
    if timeout "${EQUIV_TIMEOUT:-900}" "$root/scripts/mutants_equiv.sh" "$root" "$copy" "$file" \
         $target > "$copy/equiv.log" 2>&1; then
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
  elif verdict "$copy" > "$copy/verdict.log"; then
    echo "$id: killed by $test"
    killed=$((killed + 1))
    cat "$copy/run.log" "$copy/verdict.log" > "$build/$id.log"
    rm -rf "$copy"
  else
    echo "$id: FAIL no test verdict in the log (build error or time-out is no kill)"
    broken=$((broken + 1))
  fi
done < "$table"

if [ "$mode" = "locate" ]; then
  echo "mutants: $located located, $broken not located"
  [ "$broken" -eq 0 ]
  exit
fi

echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $broken without a verdict"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
