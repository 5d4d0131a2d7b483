#!/usr/bin/env python3
"""Applies each drawn fault to a copy of the tree and runs the test that must catch it."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
COPIED = ["rtl", "dv", "tools", "include", "syn", "Makefile"]


def load(name):
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return list(csv.DictReader(f, delimiter="\t"))


def run_one(row, build, wall):
    work = os.path.join(build, "m%03d" % int(row["id"]) if row["id"] else "base-" + row["test"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPIED:
        src = os.path.join(ROOT, item)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(src):
            shutil.copy(src, work)
    if not row["id"]:
        test = subprocess.run(["make", "--no-print-directory", row["test"]], cwd=work, capture_output=True,
                              text=True, env=dict(os.environ, BUILD=os.path.join(work, "build")))
        return row, "baseline passed" if test.returncode == 0 else "baseline failed", (test.stdout + test.stderr)[-3000:]
    target = os.path.join(work, row["file"])
    if not os.path.exists(target):
        return row, "line gone", ""
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the line may have moved with later edits; it counts as gone only if its text is gone
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone", ""
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(target, "w").write("\n".join(lines))

    env = dict(os.environ, BUILD=os.path.join(work, "build"))
    check = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "lmj_engine",
         "-f", "rtl/lmj_engine.f"],
        cwd=work, capture_output=True, text=True, env=env,
    )
    if check.returncode != 0:
        return row, "does not build", check.stderr[-2000:]
    try:
        test = subprocess.run(
            ["make", "--no-print-directory", row["test"]], cwd=work, capture_output=True, text=True,
            env=env, timeout=wall,
        )
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock limit, not a kill)", ""
    log = (test.stdout + test.stderr)[-3000:]
    return row, ("killed" if test.returncode != 0 else "survived"), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--wall", type=int, default=1200)
    parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    args = parser.parse_args()

    units = set(args.units.split())
    rows = [r for r in load("mutants.tsv") if r["unit"] in units]
    waived = {r["id"]: r["reason"] for r in load("waivers.tsv")}
    if not rows:
        print("mutants: no rows for units %s" % sorted(units))
        return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    # every test must pass on the unchanged tree first, or no kill means anything
    tests = sorted({r["test"] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = list(pool.map(lambda t: run_one({"id": "", "test": t}, build, args.wall), tests))
    failed = [(r["test"], log) for r, outcome, log in base if outcome != "baseline passed"]
    for test, log in failed:
        print("mutants: baseline %s fails on the unchanged tree" % test)
        print(log)
    if failed:
        print("0 passed, %d failed" % len(failed))
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, log in pool.map(lambda r: run_one(r, build, args.wall), rows):
            results.append((row, outcome))
            print("mutant %s %-14s %-10s %s" % (row["id"], row["unit"], outcome, row["new"]))
            if outcome != "killed" and log:
                print(log)
    with open(os.path.join(build, "results.tsv"), "w") as f:
        for row, outcome in results:
            f.write("%s\t%s\t%s\n" % (row["id"], row["unit"], outcome))
    survivors = [r for r, o in results if o.startswith("survived") and r["id"] not in waived]
    broken = [r for r, o in results if o in ("does not build", "line gone")]
    killed = sum(1 for _, o in results if o == "killed")
    print("mutants: %d killed, %d survived, %d waived, %d not applicable" % (
        killed, len(survivors), sum(1 for r, o in results if r["id"] in waived and o != "killed"), len(broken)))
    print("%d passed, %d failed" % (killed, len(survivors)))
    return 1 if survivors or broken else 0


if __name__ == "__main__":
    sys.exit(main())
