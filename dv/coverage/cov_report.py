#!/usr/bin/env python3
# =============================================================================
# cov_report.py
# Per-file line and branch coverage with exclusions
# =============================================================================

import argparse
import fnmatch
import glob
import os
import re
import sys


def read_exclusions(path):
    # file rules (glob, pattern, reason) and cover rules (instance glob, reason)
    rules = []
    covers = []
    if not os.path.exists(path):
        return rules, covers
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split("|")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"{path}:{number}: expected 'file glob | pattern | reason'")
            if fields[0].strip() == "cover":
                covers.append((fields[1].strip(), fields[2].strip()))
            else:
                rules.append((fields[0].strip(), fields[1].strip(), fields[2].strip()))
    return rules, covers


def excluded_lines(rel, lines, rules):
    # A pattern is a regular expression on the source text, or 'file' for the
    # whole file. A match that opens a begin block or a function excludes it
    # to its end.
    result = set()
    for file_glob, pattern, _ in rules:
        if not fnmatch.fnmatch(rel, file_glob):
            continue
        if pattern == "file":
            return set(range(1, len(lines) + 1))
        regex = re.compile(pattern)
        for index, text in enumerate(lines):
            if not regex.search(text):
                continue
            result.add(index + 1)
            if re.search(r"\bfunction\b", text):
                follow = index + 1
                while follow < len(lines):
                    result.add(follow + 1)
                    if re.search(r"\bendfunction\b", lines[follow]):
                        break
                    follow += 1
                continue
            opening = re.sub(r"^\s*end\b", "", text)
            depth = len(re.findall(r"\bbegin\b", opening)) - len(re.findall(r"\bend\b", opening))
            follow = index + 1
            while depth > 0 and follow < len(lines):
                result.add(follow + 1)
                depth += len(re.findall(r"\bbegin\b", lines[follow]))
                depth -= len(re.findall(r"\bend\b", lines[follow]))
                follow += 1
            # statements continued over several lines up to the semicolon
            if depth <= 0 and not re.search(r"(;|begin|end)\s*(//.*)?$", text):
                while follow < len(lines):
                    result.add(follow + 1)
                    if re.search(r";\s*(//.*)?$", lines[follow]):
                        break
                    follow += 1
    return result


def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                current = files.setdefault(os.path.realpath(text[3:]),
                                           {"line": {}, "branch": {}})
            elif text.startswith("DA:") and current is not None:
                line, count = text[3:].split(",")[:2]
                line = int(line)
                current["line"][line] = max(current["line"].get(line, 0), int(count))
            elif text.startswith("BRDA:") and current is not None:
                line, block, branch, count = text[5:].split(",")
                key = (int(line), block, branch)
                count = 0 if count == "-" else int(count)
                current["branch"][key] = max(current["branch"].get(key, 0), count)
    return files


def read_user_points(path):
    # user cover points of the merged data: (hierarchy and name, count)
    points = {}
    if not path or not os.path.exists(path):
        return points
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            name = fields.get("h", "?") + "." + fields.get("o", fields.get("page", "?"))
            points[name] = points.get(name, 0) + int(count)
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--status", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--dat", default="")
    args = parser.parse_args()

    rules, cover_rules = read_exclusions(args.exclude)
    data = read_info(args.info)
    sources = sorted(glob.glob(os.path.join(args.root, "rtl", "urn_*.sv")))

    failed = False
    print(f"{'file':28s} {'lines':>13s} {'line %':>7s} {'branches':>13s} {'branch %':>8s}  result")
    total = [0, 0, 0, 0]
    for source in sources:
        rel = os.path.relpath(source, args.root)
        with open(source) as handle:
            lines = handle.read().split("\n")
        skip = excluded_lines(rel, lines, rules)
        if len(skip) >= len([text for text in lines if text.strip()]):
            print(f"{rel:28s} {'excluded':>13s}")
            continue
        points = data.get(os.path.realpath(source), {"line": {}, "branch": {}})
        line_points = {k: v for k, v in points["line"].items() if k not in skip}
        branch_points = {k: v for k, v in points["branch"].items() if k[0] not in skip}
        line_hit = sum(1 for v in line_points.values() if v > 0)
        branch_hit = sum(1 for v in branch_points.values() if v > 0)
        line_pct = 100.0 * line_hit / len(line_points) if line_points else 0.0
        branch_pct = 100.0 * branch_hit / len(branch_points) if branch_points else 100.0
        if not points["line"] and not re.search(r"^\s*(always|always_ff|always_comb|initial)\b",
                                                "\n".join(text for index, text in enumerate(lines, 1)
                                                          if index not in skip),
                                                re.MULTILINE):
            print(f"{rel:28s} {'no statements':>13s}")
            continue
        if not points["line"]:
            verdict = "FAIL (no test reaches it)"
        elif line_pct < args.target or branch_pct < args.target:
            verdict = "FAIL"
        else:
            verdict = "ok"
        failed |= verdict != "ok"
        total[0] += line_hit
        total[1] += len(line_points)
        total[2] += branch_hit
        total[3] += len(branch_points)
        print(f"{rel:28s} {line_hit:6d}/{len(line_points):<6d} {line_pct:7.1f} "
              f"{branch_hit:6d}/{len(branch_points):<6d} {branch_pct:8.1f}  {verdict}")

    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    print(f"{'total':28s} {total[0]:6d}/{total[1]:<6d} {line_pct:7.1f} "
          f"{total[2]:6d}/{total[3]:<6d} {branch_pct:8.1f}")

    # every cover point of every instance is reached or excluded with a reason
    user = read_user_points(args.dat)
    user_hit = sum(1 for count in user.values() if count > 0)
    waived = {}
    for name, count in user.items():
        if count == 0:
            for pattern, reason in cover_rules:
                if fnmatch.fnmatch(name, pattern):
                    waived[name] = reason
                    break
    missed = sorted(name for name, count in user.items() if count == 0 and name not in waived)
    print(f"cover points of every instance: {len(user)}, {user_hit} reached, "
          f"{len(waived)} excluded, {len(missed)} neither")
    for name in sorted(waived):
        print(f"  excluded: {name}")
    for name in missed:
        print(f"  never reached: {name}")
    failed |= bool(missed)

    with open(args.status) as handle:
        bad = [text.strip() for text in handle
               if not text.strip().endswith((" PASS", " NO_RTL", " KNOWN_ISSUE"))]
    for text in bad:
        print(f"test not passing: {text}")
    failed |= bool(bad)
    print("FAIL coverage target of %.0f%% not met" % args.target if failed
          else "PASS coverage target of %.0f%% met" % args.target)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
