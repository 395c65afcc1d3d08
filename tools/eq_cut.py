#!/usr/bin/env python3
# =============================================================================
# eq_cut.py
# Cut a word-level reference at its registers
# =============================================================================
# usage: tools/eq_cut.py IN.v OUT.v MODULE [PREFIX...]
#   Prints every register as name and width, one a line.
import re
import sys

# Every register becomes an input (its output, NAME.q) and an output (its
# next state, NAME.d), so the module holds logic alone. A register with an
# asynchronous reset loads its reset value into the next state while the
# reset is asserted, so the reset value and polarity are compared as well.
# NAME is the register's output net, less any of the instance prefixes.
src, dst, module = sys.argv[1:4]
prefixes = sys.argv[4:]
text = open(src).read()

adff = re.compile(
    r"\\\$adff\s+#\(\s*\.ARST_POLARITY\(([^)]*)\),\s*\.ARST_VALUE\(([^)]*)\),\s*"
    r"\.CLK_POLARITY\(([^)]*)\),\s*\.WIDTH\(32'd(\d+)\)\s*\)\s*\S+\s*\(\s*"
    r"\.ARST\(([^)]*)\),\s*\.CLK\(([^)]*)\),\s*\.D\(([^;]*?)\),\s*\.Q\(([^;]*?)\)\s*\);")
dff = re.compile(
    r"\\\$dff\s+#\(\s*\.CLK_POLARITY\(([^)]*)\),\s*\.WIDTH\(32'd(\d+)\)\s*\)\s*\S+\s*\(\s*"
    r"\.CLK\(([^)]*)\),\s*\.D\(([^;]*?)\),\s*\.Q\(([^;]*?)\)\s*\);")
ports = []
clocks = set()


def port_name(q):
    name = q.strip().lstrip("\\")
    for prefix in prefixes:
        if name.startswith(prefix + "."):
            name = name[len(prefix) + 1:]
    return name


def cut(q, d, width, clock, clock_pol):
    if clock_pol != "1'h1":
        sys.exit(f"{q}: register on the falling edge")
    clocks.add(clock.strip())
    name = port_name(q)
    ports.append((name, width))
    return f"assign {q} = \\{name}.q ;\n  assign \\{name}.d = {d};"


def cut_adff(m):
    pol, value, clock_pol, width, arst, clock, d, q = m.groups()
    return cut(q, f"(({arst}) == {pol}) ? {value} : ({d})", int(width), clock, clock_pol)


def cut_dff(m):
    clock_pol, width, clock, d, q = m.groups()
    return cut(q, f"({d})", int(width), clock, clock_pol)


text = adff.sub(cut_adff, text)
text = dff.sub(cut_dff, text)

# nothing else may hold state
left = re.findall(r"\\\$\w*(?:dff|dlatch|sr|mem|fsm)\w*\s", text)
if left:
    sys.exit(f"cells that hold state are left: {' '.join(sorted(set(left)))}")
if len(clocks) > 1:
    sys.exit(f"registers on several clocks: {' '.join(sorted(clocks))}")
names = [name for name, _ in ports]
if len(set(names)) != len(names):
    sys.exit("two registers take one name")

header = re.compile(r"^module \S+\((.*?)\);", re.M | re.S)
match = header.search(text)
if not match:
    sys.exit("no module header")
extra = "".join(f", \\{name}.q , \\{name}.d " for name in names)
decls = "".join(f"\n  input [{width - 1}:0] \\{name}.q ;\n  output [{width - 1}:0] \\{name}.d ;"
                for name, width in ports)
text = (text[:match.start()] + f"module {module}({match.group(1)}{extra});" + decls
        + text[match.end():])
open(dst, "w").write(text)
for name, width in sorted(ports):
    print(f"{name}\t{width}")
