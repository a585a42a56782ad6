#!/usr/bin/env python3
"""Summarize merged Verilator coverage of the RTL and check the 90% goal."""
import fnmatch
import sys
from collections import defaultdict

GOAL = 90.0


def main():
    info, exclusions = sys.argv[1], sys.argv[2]
    excluded = []
    for line in open(exclusions):
        line = line.strip()
        if line and not line.startswith("#"):
            pattern, reason = line.split(None, 1)
            excluded.append((pattern, reason))
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for line in open(info):
        if line.startswith("SF:"):
            current = line[3:].strip()
        elif line.startswith("DA:") and current:
            number, hits = line[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
        elif line.startswith("BRDA:") and current:
            number, block, branch, hits = line[5:].strip().split(",")
            key = (int(number), block, branch)
            value = 0 if hits == "-" else int(hits)
            branches[current][key] = max(branches[current].get(key, 0), value)
    total = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':48} {'lines':>12} {'branches':>12}")
    for path in sorted(set(lines) | set(branches)):
        rel = path[path.find("rtl/"):] if "rtl/" in path else None
        if rel is None:
            continue
        skip = [
            (p, r) for p, r in excluded if fnmatch.fnmatch(rel, p)
        ]
        if skip:
            print(f"{rel:48} excluded: {skip[0][1]}")
            continue
        row = []
        for kind, table in (("lines", lines), ("branches", branches)):
            points = table.get(path, {})
            covered = sum(1 for hits in points.values() if hits > 0)
            total[kind][0] += covered
            total[kind][1] += len(points)
            row.append(f"{covered}/{len(points)}")
        print(f"{rel:48} {row[0]:>12} {row[1]:>12}")
    ok = True
    for kind, (covered, count) in total.items():
        if count == 0:
            print(f"ERROR: no {kind} points found")
            ok = False
            continue
        share = 100.0 * covered / count
        print(f"coverage {kind}: {share:.1f}% ({covered} of {count}), goal {GOAL:.0f}%")
        if share < GOAL:
            print(f"ERROR: {kind} {share:.1f}% ({covered} of {count}), below the goal of {GOAL:.0f}%")
            ok = False
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
