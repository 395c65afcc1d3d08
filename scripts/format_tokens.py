#!/usr/bin/env python3
# =============================================================================
# format_tokens.py
# Token streams of RTL files before and after formatting
# =============================================================================
"""Compare SystemVerilog files token by token, with whitespace ignored.

Usage: format_tokens.py BEFORE AFTER [BEFORE AFTER ...]
       format_tokens.py --rev REV FILE [FILE ...]

With --rev each file as committed at REV is compared with the work tree.
Comments count as tokens, without the whitespace around them.
"""

import argparse
import os
import re
import subprocess
import sys

# longest first, so that every operator is taken whole
OPERATORS = sorted(
    """<<<= >>>= <<< >>> === !== ==? !=? <-> |-> |=> ->> <<= >>= &&& ## :: := :/
    +: -: == != <= >= && || ** << >> -> ++ -- += -= *= /= %= &= |= ^= ~& ~| ~^ ^~
    .* @@""".split(),
    key=len,
    reverse=True,
)

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<line>//[^\n]*)
  | (?P<block>/\*.*?\*/)
  | (?P<string>"(?:\\.|[^"\\\n])*")
  | (?P<number>\d[\d_]*(?:\.\d[\d_]*)?(?:[eE][+-]?\d+)?)
  | (?P<based>'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+)
  | (?P<word>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z0-9_$]+|`[A-Za-z_][A-Za-z0-9_]*|\\\S+)
  | (?P<operator>"""
    + "|".join(re.escape(op) for op in OPERATORS)
    + r""")
  | (?P<single>[^\s])
    """,
    re.VERBOSE | re.DOTALL,
)


def tokens(text, name):
    result = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if match is None:
            sys.exit(f"{name}: can't lex at offset {position}")
        kind = match.lastgroup
        value = match.group()
        position = match.end()

        if kind == "space":
            continue
        if kind == "line":
            value = value.rstrip()
        elif kind == "block":
            value = " ".join(value.split())
        elif kind == "string" and "\n" in value:
            sys.exit(f"{name}: string over a line break at offset {match.start()}")

        line = text.count("\n", 0, match.start()) + 1
        result.append((value, line))
    return result


def compare(before_text, after_text, before_name, after_name):
    before = tokens(before_text, before_name)
    after = tokens(after_text, after_name)
    for index, (old, new) in enumerate(zip(before, after)):
        if old[0] != new[0]:
            print(f"DIFFER {before_name}:{old[1]} {old[0]!r} against "
                  f"{after_name}:{new[1]} {new[0]!r} (token {index})")
            return False
    if len(before) != len(after):
        print(f"DIFFER {before_name} has {len(before)} tokens, {after_name} {len(after)}")
        return False
    print(f"SAME {after_name} ({len(after)} tokens)")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rev", help="git revision of the files before formatting")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    pairs = []
    if args.rev:
        for path in args.files:
            relative = os.path.relpath(path)
            committed = subprocess.run(
                ["git", "show", f"{args.rev}:./{relative}"], capture_output=True, text=True
            )
            if committed.returncode != 0:
                sys.exit(f"{path}: not at {args.rev}: {committed.stderr.strip()}")
            pairs.append((committed.stdout, open(path).read(), f"{args.rev}:{path}", path))
    else:
        if len(args.files) % 2:
            sys.exit("files must come in pairs, before and after")
        for before, after in zip(args.files[0::2], args.files[1::2]):
            pairs.append((open(before).read(), open(after).read(), before, after))

    same = sum(compare(*pair) for pair in pairs)
    print(f"{same} passed, {len(pairs) - same} failed")
    return 0 if same == len(pairs) else 1


if __name__ == "__main__":
    sys.exit(main())
