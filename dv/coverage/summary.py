#!/usr/bin/env python3
"""Sums the simulator's merged line and branch coverage per unit and in total."""
import argparse
import fnmatch
import re
import shlex
import sys


def read_info(path):
    lines, branches, source = {}, {}, None
    with open(path) as handle:
        for text in handle:
            kind, _, value = text.strip().partition(":")
            if kind == "SF":
                source = value
            elif kind == "DA":
                number, count = value.split(",")[:2]
                key = (source, int(number))
                lines[key] = lines.get(key, 0) + int(count)
            elif kind == "BRDA":
                number, block, arm, count = value.split(",")
                key = (source, int(number), block, arm)
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    return lines, branches


def region_end(text, start):
    depth = 0
    for number in range(start, len(text)):
        word = text[number].strip()
        if word.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif word.startswith(("`else", "`endif")) and depth == 1:
            return number + 1
        elif word.startswith("`endif"):
            depth -= 1
    return len(text)


def excluded_lines(pattern, kind, match, sources):
    """Returns {(file, line)} for one exclusion over every source that the pattern names."""
    found = set()
    for source in sources:
        if not fnmatch.fnmatch(source, pattern):
            continue
        text = open(source).read().split("\n")
        for index, line in enumerate(text):
            stripped = line.strip()
            if kind == "region" and stripped.startswith(match):
                found |= {(source, n) for n in range(index + 1, region_end(text, index) + 1)}
            elif kind == "function" and re.match(r"function\b.*\b%s\s*\(" % re.escape(match), stripped):
                end = next(n for n in range(index, len(text)) if text[n].strip().startswith("endfunction"))
                found |= {(source, n) for n in range(index + 1, end + 2)}
            elif kind == "line" and match in stripped:
                found.add((source, index + 1))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lines", required=True, help="report of the line points")
    parser.add_argument("--branches", required=True, help="report of the branch points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--unit", action="append", default=[], help="name=path,path")
    args = parser.parse_args()

    lines = read_info(args.lines)[0]
    branches = read_info(args.branches)[1]
    units = []
    for item in args.unit:
        name, _, paths = item.partition("=")
        units.append((name, paths.split(",")))

    def unit_of(source):
        for name, paths in units:
            if any(source == p or source.startswith(p.rstrip("/") + "/") for p in paths):
                return name
        return None

    sources = sorted({key[0] for key in lines} | {key[0] for key in branches})
    measured = [s for s in sources if unit_of(s)]
    if not measured:
        print("coverage: no RTL source in %s" % args.lines)
        return 1

    # exclusions
    dropped, failed = set(), False
    print("exclusions:")
    for text in open(args.exclusions):
        if not text.strip() or text.startswith("#"):
            continue
        pattern, kind, match, *words = shlex.split(text)
        reason = " ".join(words)
        found = excluded_lines(pattern, kind, match, measured)
        points = sum(1 for key in lines if key[:2] in found) + sum(1 for key in branches if key[:2] in found)
        print("  %-34s %-8s %-34s %4d points  %s" % (pattern, kind, match[:34], points, reason))
        if not points:
            print("  the exclusion above matches no measured point")
            failed = True
        dropped |= found

    # sums
    totals = {}
    for table, column in ((lines, 0), (branches, 2)):
        for key, count in table.items():
            unit = unit_of(key[0])
            if unit is None or key[:2] in dropped:
                continue
            for name in (unit, "total"):
                row = totals.setdefault(name, [0, 0, 0, 0])
                row[column] += 1
                row[column + 1] += count > 0

    def percent(hit, count):
        return 100.0 * hit / count if count else 0.0

    print("%-20s %15s %15s" % ("unit", "lines", "branches"))
    for name in [name for name, _ in units if name in totals] + ["total"]:
        count, hit, arms, taken = totals[name]
        print("%-20s %6.1f%% %6d %6.1f%% %6d" % (name, percent(hit, count), count, percent(taken, arms), arms))
    line_total = percent(totals["total"][1], totals["total"][0])
    branch_total = percent(totals["total"][3], totals["total"][2])
    if line_total < args.goal or branch_total < args.goal:
        print("coverage: %.1f%% of lines and %.1f%% of branches, below %.0f%%" % (line_total, branch_total, args.goal))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
