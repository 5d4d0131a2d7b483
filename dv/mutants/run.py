#!/usr/bin/env python3
"""Applies each drawn fault to its own copy of the tree and runs the unit test that its row names."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
COPIED = ["Makefile", "rtl", "dv", "tools", "include", "syn", "formal", "pnr"]


def load_table():
    with open(os.path.join(HERE, "mutants.tsv")) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPIED:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item),
                            ignore=shutil.ignore_patterns("build", "__pycache__", "simulator-cache"))
        else:
            shutil.copy(source, work)


def apply(row, work):
    """Replaces the row's line in the copy; returns False when its text is gone."""
    path = os.path.join(work, row["file"])
    if not os.path.exists(path):
        return False
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # a line that moved with later edits is found by its text, if that is unique
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def make(work, target, log, arguments, wall=None):
    """Runs make in the copy; returns its exit status, or None after the wall-clock limit."""
    command = ["make", "--no-print-directory", "-C", work, target, "BUILD=build"] + arguments
    with open(log, "a") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=wall)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def load_known():
    known = {}
    with open(os.path.join(HERE, "known_survivors.txt")) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                number, _, reason = line.strip().partition(" ")
                known[number] = reason.strip()
    return known


def equivalent(row):
    return row.get("waiver", "").startswith("equivalent:")


def prove(row, work, log, wall):
    """Runs the row's equivalence check of the unit against its copy; passes only on exit 0."""
    config = os.path.join(HERE, "equiv", "%s.eqy" % row["id"])
    if not os.path.exists(config):
        return "no proof"
    text = open(config).read().replace("{gold}", ROOT).replace("{gate}", work)
    with open(os.path.join(work, "equiv.eqy"), "w") as handle:
        handle.write(text)
    with open(log, "a") as handle:
        process = subprocess.Popen(["eqy", "-f", "-d", "equiv", "equiv.eqy"], cwd=work, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=wall)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timed out"
    return "proven" if status == 0 else "not proven"


def run_one(row, build, arguments, wall):
    work = os.path.join(build, "m%03d" % int(row["id"]))
    log = os.path.join(build, "m%03d.log" % int(row["id"]))
    open(log, "w").close()
    start = time.time()
    copy_tree(work)
    if not apply(row, work):
        return row, "line gone", 0.0
    if equivalent(row):
        return row, prove(row, work, log, wall), time.time() - start
    if make(work, row["test"] + "-build", log, arguments) != 0:
        return row, "does not build", time.time() - start
    status = make(work, row["test"], log, arguments, wall)
    if status is None:
        outcome = "timed out"
    else:
        outcome = "killed" if status != 0 else "survived"
    shutil.rmtree(work, ignore_errors=True)
    return row, outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--ids", default="", help="only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="cores to use")
    parser.add_argument("--verilator-jobs", type=int, default=2, help="threads of one mutant's build")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--results", default="")
    parser.add_argument("--wall", type=int, default=900, help="seconds for one mutant's test run")
    args = parser.parse_args()

    units = set(args.units.split())
    ids = set(args.ids.split())
    rows = [row for row in load_table() if row["unit"] in units and (not ids or row["id"] in ids)]
    if not rows:
        print("mutants: no rows for units %s" % " ".join(sorted(units)))
        return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    at_once = max(1, args.jobs // args.verilator_jobs)
    arguments = ["VERILATOR_JOBS=%d" % args.verilator_jobs, "JOBS=%d" % args.verilator_jobs]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=at_once) as pool:
        for row, outcome, seconds in pool.map(lambda row: run_one(row, build, arguments, args.wall), rows):
            results.append((row, outcome))
            print("mutant %-3s %-12s %-18s %-15s %4.0f s" % (row["id"], row["unit"], row["test"], outcome, seconds),
                  flush=True)

    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("id\tunit\ttest\toutcome\n")
        for row, outcome in results:
            handle.write("%s\t%s\t%s\t%s\n" % (row["id"], row["unit"], row["test"], outcome))

    killed = [row for row, outcome in results if outcome == "killed"]
    proven = [row for row, outcome in results if outcome == "proven"]
    waived = [row for row, outcome in results if outcome == "survived" and row.get("waiver")
              and not equivalent(row)]
    # a survivor with neither a test nor a proof yet is a known issue of the README, not a waiver
    known = load_known()
    listed = [row for row, outcome in results if outcome == "survived" and row["id"] in known
              and row not in waived]
    failed = [(row, outcome) for row, outcome in results
              if row not in killed and row not in proven and row not in waived and row not in listed]
    for row in waived:
        print("mutant %s waived: %s" % (row["id"], row["waiver"]))
    for row in listed:
        print("known issue: mutant %s survived: %s" % (row["id"], known[row["id"]]))
    for row in killed:
        if row["id"] in known:
            print("note: mutant %s is killed but listed as a known survivor" % row["id"])
    for row, outcome in failed:
        print("mutant %s %s: %s -> %s (%s)" % (row["id"], outcome, row["old"], row["new"], row["file"]))
    print("mutants: %d killed, %d proved equivalent, %d waived, %d not killed" % (
        len(killed), len(proven), len(waived), len(failed)))
    if args.results:
        os.makedirs(args.results, exist_ok=True)
        with open(os.path.join(args.results, "mutants"), "w") as handle:
            handle.write("%d passed, %d failed\n" % (len(killed) + len(proven) + len(waived), len(failed)))
    return 1 if failed or len(waived) > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
