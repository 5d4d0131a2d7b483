#!/usr/bin/env python3
"""Runs the coverage merge on the probe's data and compares with the probe's own markers."""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
PROBE = os.path.relpath(os.path.join(HERE, "lmj_coverage_probe.sv"), ROOT)
MARKER = re.compile(r"//\s*(missed|excluded)\b(.*)$")
LISTED = re.compile(r"^\s+(\d+) (\S+)\s")
FIGURES = re.compile(r"^probe\s+(\d+)/(\d+)\s+\S+%\s+(\d+)/(\d+)\s+\S+%")


def expected():
    missed = set()
    excluded = set()
    with open(os.path.join(ROOT, PROBE)) as handle:
        for number, text in enumerate(handle, 1):
            found = MARKER.search(text)
            if not found:
                continue
            if found.group(1) == "excluded":
                excluded.add(number)
            for kind in found.group(2).split():
                missed.add((number, kind))
    return missed, excluded


def merge(build, out, exclusions, goal):
    command = [sys.executable, os.path.join(HERE, os.pardir, "coverage.py"), "--build", build,
               "--out", out, "--goal", str(goal), "--rtl", os.path.dirname(PROBE),
               "--exclusions", exclusions, "--no-run", "--run", "probe:none:data:" + PROBE,
               "--unit", "probe:" + os.path.dirname(PROBE)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def main():
    build = sys.argv[1]
    out = os.path.join(build, "merged")
    passed = failed = 0

    def check(condition, text):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print("FAIL " + text)

    missed, excluded = expected()
    exclusions = os.path.join(build, "exclusions.txt")
    with open(exclusions, "w") as handle:
        handle.write('%s case "// excluded" unreachable default\n' % PROBE)

    # figures and listing at a goal the probe meets
    status, log = merge(build, out, exclusions, 0)
    check(status == 0, "merge at goal 0 exited with %d\n%s" % (status, log))
    listed = set()
    with open(os.path.join(out, "uncovered.txt")) as handle:
        for text in handle:
            found = LISTED.match(text)
            if found:
                listed.add((int(found.group(1)), found.group(2)))
    check(listed == missed, "uncovered %s, markers %s" % (sorted(listed), sorted(missed)))
    check(not any(line in excluded for line, _ in listed), "an excluded line is listed")
    figures = [FIGURES.match(text) for text in log.splitlines()]
    figures = [found for found in figures if found]
    check(len(figures) == 1, "no figures for the probe unit\n%s" % log)
    if figures:
        lines_hit, lines, arms_hit, arms = (int(value) for value in figures[0].groups())
        missed_lines = sum(1 for _, kind in missed if kind == "line")
        check(lines - lines_hit == missed_lines, "%d of %d lines uncovered, %d marked" % (
            lines - lines_hit, lines, missed_lines))
        check(arms - arms_hit == len(missed) - missed_lines, "%d of %d arms uncovered" % (
            arms - arms_hit, arms))

    # the goal is enforced
    status, log = merge(build, out, exclusions, 100)
    check(status != 0 and "probe is below 100%" in log, "goal 100 passed\n%s" % log)

    # an exclusion of a reached arm or of nothing fails
    with open(exclusions, "w") as handle:
        handle.write("%s case \"3'd0: value\" claimed unreachable\n" % PROBE)
        handle.write('%s lines "no such text" stale entry\n' % PROBE)
    status, log = merge(build, out, exclusions, 0)
    check(status != 0 and "was reached" in log, "a reached exclusion passed\n%s" % log)
    check("matches nothing" in log, "a stale exclusion passed\n%s" % log)

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
