#!/usr/bin/env python3
"""RTL line and branch coverage and the test plan's cover points, from Verilator data."""
import argparse
import collections
import glob
import os
import re
import sys

GOAL = 90.0

# the corner cases the requirements name, each of which must be hit
REQUIRED = [
    "cover_broadcast_with_dispatch",
    "cover_mispredict_with_cancel",
    "cover_bundle_same_rd",
    "cover_flush_pool_low",
    "cover_wide_burst",
]

# Per block: the measured RTL files, where the cover points sit and which must
# be hit. The load-store unit's points are listed with their counts, and one
# never hit is a miss that does not fail the check. Every point of the front
# end must be hit.
BLOCKS = {
    "iq": {"rtl": r"rtl/[^/]+\.v", "points": "dv/cov/", "required": REQUIRED},
    "lsu": {"rtl": r"rtl/lsu/[^/]+\.v", "points": "dv/lsu/cov/", "required": None},
    "fe": {"rtl": r"rtl/(fe|ram)/[^/]+\.v", "points": "dv/fe/cov/", "required": None, "all_hit": True},
}


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '"):
                raise ValueError(f"{path}:{number}: unexpected line")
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
            if len(parts) != 4 or not all(parts):
                raise ValueError(f"{path}:{number}: want 'file | source text | kinds | reason'")
            parts[2] = set(parts[2].split())
            rules.append(parts)
    return rules


def is_branch(point):
    # Verilator files if/else and ?: outcomes as branch points and case items as lines
    return point["t"] == "branch" or (point["t"] == "line" and point.get("o") == "case")


class Coverage:
    """Line and branch points of rtl/, merged over instances and builds by source position."""

    def __init__(self, rules, rtl):
        self.rules = rules
        self.rtl = rtl
        self.sources = {}
        self.lines = collections.defaultdict(dict)
        self.branches = collections.defaultdict(dict)
        self.excluded = collections.defaultdict(set)
        self.used = collections.defaultdict(set)

    def text(self, name, number):
        if name not in self.sources:
            with open(name) as handle:
                self.sources[name] = handle.read().split("\n")
        lines = self.sources[name]
        return lines[number - 1] if number <= len(lines) else ""

    def add(self, point):
        name = point.get("f", "")
        if point.get("t") not in ("line", "branch") or not re.fullmatch(self.rtl, name):
            return
        number = int(point["l"])
        kind = point.get("o", "")
        key = (number, int(point.get("n", 0)), point["t"], kind)
        text = self.text(name, number)
        for rule in self.rules:
            if rule[0] == name and rule[1] in text and kind in rule[2]:
                self.used[id(rule)].add(key)
                self.excluded[name].add(key)
                return
        if is_branch(point):
            self.branches[name][key] = self.branches[name].get(key, 0) + point["count"]
        spans = set()
        for item in point.get("S", point["l"]).split(","):
            first, _, last = item.partition("-")
            spans.update(range(int(first), int(last or first) + 1))
        for span in spans:
            self.lines[name][span] = self.lines[name].get(span, 0) + point["count"]

    def table(self, title):
        print(title)
        print(f"  {'file':22} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded':>9}")
        total = [0, 0, 0, 0]
        for name in sorted(set(self.lines) | set(self.branches)):
            line_hit = sum(1 for count in self.lines[name].values() if count)
            line_all = len(self.lines[name])
            branch_hit = sum(1 for count in self.branches[name].values() if count)
            branch_all = len(self.branches[name])
            total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
            print(f"  {name:22} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):>6} "
                  f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):>6} "
                  f"{len(self.excluded[name]):9}")
        print(f"  {'total':22} {total[0]:5}/{total[1]:<5} {percent(total[0], total[1]):>6} "
              f"{total[2]:5}/{total[3]:<5} {percent(total[2], total[3]):>6}")
        return total

    def misses(self, path):
        with open(path, "w") as handle:
            for name in sorted(self.branches):
                for key, count in sorted(self.branches[name].items()):
                    if not count:
                        handle.write(f"{name}:{key[0]} {key[3]}: {self.text(name, key[0]).strip()}\n")
            for name in sorted(self.lines):
                for number, count in sorted(self.lines[name].items()):
                    if not count:
                        handle.write(f"{name}:{number} line: {self.text(name, number).strip()}\n")


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def unit_points(hits, ok, line_hit, line_all, branch_hit, branch_all, all_hit=False):
    print("\ncover points, hits over all runs")
    totals = {label: sum(hits[label].values()) for label in sorted(hits)}
    for label, count in totals.items():
        print(f"  {label:40} {count:8}  {'hit' if count else 'miss'}")
    missed = [label for label, count in totals.items() if not count]
    for label in missed:
        print(f"miss: {label} never hit")
    if all_hit and missed:
        ok = False
    if not totals:
        print("no cover point of the unit in the build, so the cover-point check cannot run")
        ok = False

    line_pct = 100.0 * line_hit / max(line_all, 1)
    branch_pct = 100.0 * branch_hit / max(branch_all, 1)
    ok = ok and line_all > 0 and line_pct >= GOAL and branch_pct >= GOAL
    print(f"\nlines {line_pct:.1f}%, branches {branch_pct:.1f}% (goal {GOAL:.0f}% each), "
          f"cover points hit {len(totals) - len(missed)} of {len(totals)}: {'met' if ok else 'not met'}")
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="folder with one folder per run holding coverage.dat")
    parser.add_argument("exclusions")
    parser.add_argument("--misses", help="file to list every missed line and branch in")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="iq")
    args = parser.parse_args()
    block = BLOCKS[args.block]

    ok = True
    rules = read_exclusions(args.exclusions)
    merged = Coverage(rules, block["rtl"])
    per_build = collections.defaultdict(lambda: Coverage(rules, block["rtl"]))
    hits = collections.defaultdict(collections.Counter)
    builds = set()

    dats = sorted(glob.glob(os.path.join(args.runs, "*", "coverage.dat")))
    if not dats:
        print("no coverage data")
        return 1
    for dat in dats:
        build = os.path.basename(os.path.dirname(dat)).split(".")[0]
        builds.add(build)
        for point in read_points(dat):
            merged.add(point)
            per_build[build].add(point)
            if point.get("t") == "user" and point.get("f", "").startswith(block["points"]):
                hits[point["o"]][build] += point["count"]

    for build in sorted(per_build) if len(per_build) > 1 else []:
        per_build[build].table(f"{build} runs alone")
        print()
    line_hit, line_all, branch_hit, branch_all = merged.table("all runs merged")
    if args.misses:
        merged.misses(args.misses)

    print("\nexclusions (points, file, source text, kinds, reason)")
    for rule in rules:
        print(f"  {len(merged.used[id(rule)]):4}  {rule[0]} | {rule[1]} | {' '.join(sorted(rule[2]))} | {rule[3]}")
        if not merged.used[id(rule)]:
            print("  the exclusion above matched no point")
            ok = False

    if block["required"] is None:
        return unit_points(hits, ok, line_hit, line_all, branch_hit, branch_all, block.get("all_hit", False))

    print("\ncover points, hits per run group")
    required_hit = 0
    for label in sorted(set(hits) | set(REQUIRED)):
        counts = "  ".join(f"{b} {hits[label][b]:6}" for b in sorted(builds))
        state = "hit" if sum(hits[label].values()) else "not hit"
        need = "required" if label in REQUIRED else ""
        print(f"  {label:32} {state:8} {need:8}  {counts}")
        required_hit += label in REQUIRED and state == "hit"

    line_pct = 100.0 * line_hit / max(line_all, 1)
    branch_pct = 100.0 * branch_hit / max(branch_all, 1)
    ok = ok and line_pct >= GOAL and branch_pct >= GOAL and required_hit == len(REQUIRED)
    print(f"\nlines {line_pct:.1f}%, branches {branch_pct:.1f}% (goal {GOAL:.0f}% each), "
          f"required cover points hit {required_hit} of {len(REQUIRED)}: {'met' if ok else 'not met'}")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, KeyError) as error:
        print(f"summary failed: {error}")
        sys.exit(1)
