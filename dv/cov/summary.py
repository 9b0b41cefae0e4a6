#!/usr/bin/env python3
"""Per-file line and branch coverage of rtl/*.v from merged Verilator data."""
import collections
import glob
import os
import re
import sys

GOAL = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rsplit("'", 1)
            fields = dict(f.split("\x02", 1) for f in body[3:].split("\x01") if "\x02" in f)
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split("|")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"{path}:{number}: want 'file | source text | reason'")
            rules.append(parts)
    return rules


def main(merged, runs_dir, exclusions_path):
    rules = read_exclusions(exclusions_path)
    sources = {}
    used = collections.Counter()
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    excluded = collections.defaultdict(lambda: [0, 0])

    for point in read_points(merged):
        name = point.get("f", "")
        if point.get("t") != "line" or not re.fullmatch(r"rtl/[^/]+\.v", name):
            continue
        if name not in sources:
            with open(name) as handle:
                sources[name] = handle.read().split("\n")
        spans = set()
        for item in point.get("S", point["l"]).split(","):
            first, _, last = item.partition("-")
            spans.update(range(int(first), int(last or first) + 1))
        number = int(point["l"])
        text = sources[name][number - 1] if number <= len(sources[name]) else ""
        rule = next((r for r in rules if r[0] == name and r[1] in text), None)
        is_branch = point.get("o") in BRANCH_KINDS
        if rule:
            used[tuple(rule)] += 1
            excluded[name][1 if is_branch else 0] += 1
            continue
        for span in spans:
            lines[name][span] = lines[name].get(span, 0) + point["count"]
        if is_branch:
            branches[name][0] += 1
            branches[name][1] += point["count"] > 0

    print(f"{'file':24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8} {'excluded':>9}")
    total = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_total = len(lines[name])
        line_hit = sum(1 for count in lines[name].values() if count > 0)
        branch_total, branch_hit = branches[name]
        total = [total[0] + line_hit, total[1] + line_total, total[2] + branch_hit, total[3] + branch_total]
        print(f"{name:24} {line_hit:6}/{line_total:<6} {100.0 * line_hit / max(line_total, 1):7.1f} "
              f"{branch_hit:6}/{branch_total:<6} {(100.0 * branch_hit / branch_total) if branch_total else float('nan'):8.1f} "
              f"{sum(excluded[name]):9}")

    print("\nexclusions (points, reason)")
    for rule in rules:
        print(f"  {used[tuple(rule)]:4}  {rule[0]}: {rule[1]} -- {rule[2]}")
        if not used[tuple(rule)]:
            print(f"  warning: the exclusion above matched nothing")

    print("\ncover points (hits per build)")
    hits = collections.defaultdict(collections.Counter)
    builds = set()
    for dat in sorted(glob.glob(os.path.join(runs_dir, "*", "coverage.dat"))):
        build = os.path.basename(os.path.dirname(dat)).split(".")[0]
        for point in read_points(dat):
            if point.get("t") == "user" and point.get("f", "").startswith("dv/cov/"):
                builds.add(build)
                with open(point["f"]) as handle:
                    label = handle.read().split("\n")[int(point["l"]) - 1].split(":")[0].strip()
                hits[label][build] += point["count"]
    for label in sorted(hits):
        print(f"  {label:34} " + "  ".join(f"{b} {hits[label][b]:7}" for b in sorted(builds)))

    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    verdict = "met" if line_pct >= GOAL and branch_pct >= GOAL else "not met"
    print(f"\ntotal lines {total[0]}/{total[1]} {line_pct:.1f}%, "
          f"branches {total[2]}/{total[3]} {branch_pct:.1f}%")
    print(f"goal {GOAL:.0f}% of lines and branches: {verdict}")
    return verdict == "met"


if __name__ == "__main__":
    sys.exit(0 if main(*sys.argv[1:4]) else 1)
