#!/usr/bin/env python3
"""Runs the lifting unit testbench on random sequences and compares with the reference model."""
import argparse
import importlib.util
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
REFERENCE = os.path.join(ROOT, "dv", "model", "dwt_ref.py")
FILE_LIST = os.path.join("dv", "dwt_spectral", "lift.f")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.M)
FILTER_53 = 0
FILTER_97 = 1

# name: seed, percent of clocks without a pair, largest sample magnitude
CASES = {
    "full_rate": (3, 0, 8192),
    "gaps": (5, 40, 8192),
    "wide": (7, 10, 1 << 18),
}
LENGTHS = (4, 6, 8, 16, 32, 128, 256, 512)


def load_reference(path):
    spec = importlib.util.spec_from_file_location("dwt_ref", path)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, os.path.dirname(path))
    spec.loader.exec_module(module)
    return module


def make_sequences(seed, magnitude, count):
    generator = np.random.default_rng(seed)
    sequences = []
    for index in range(count):
        length = int(generator.choice(LENGTHS))
        filter_code = FILTER_97 if generator.random() < 0.7 else FILTER_53
        if index % 5 == 4:
            # a steep ramp and its mirror reach the largest step results
            values = np.resize([magnitude - 1, -magnitude], length)
        else:
            values = generator.integers(-magnitude, magnitude, length)
        sequences.append((filter_code, np.asarray(values, dtype=np.int64)))
    return sequences


def expected(reference, filter_code, values):
    lift = reference.lift97_int if filter_code == FILTER_97 else reference.lift53_int
    return np.asarray(lift(values), dtype=np.int64)


def build(build_dir, verilator):
    target = os.path.join(build_dir, "obj_lift")
    os.makedirs(target, exist_ok=True)
    command = [verilator, "--binary", "--assert", "--timing", "--coverage-line", "-O2", "-Wno-lint",
               "-Wno-style", "-Wno-fatal", "-Werror-USERERROR", "--top-module", "tb_lift", "-j", "3", "-Mdir", target,
               "-o", "Vtb_lift", "-CFLAGS", "-O1", "-f", FILE_LIST]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-3000:] + result.stderr[-3000:])
        return None
    return os.path.join(target, "Vtb_lift")


def prepare(name, build_dir, count):
    seed, gap, magnitude = CASES[name]
    work = os.path.join(build_dir, "lift", name)
    os.makedirs(work, exist_ok=True)
    out_path = os.path.join(work, "out.txt")
    if os.path.exists(out_path):
        os.remove(out_path)
    sequences = make_sequences(seed, magnitude, count)
    with open(os.path.join(work, "in.txt"), "w") as handle:
        handle.write("%d\n" % len(sequences))
        for filter_code, values in sequences:
            handle.write("%d %d %s\n" % (filter_code, values.size, " ".join(str(v) for v in values)))
    arguments = ["+seed=%d" % seed, "+gap=%d" % gap, "+in=" + os.path.join(work, "in.txt"),
                 "+out=" + out_path]
    return work, sequences, arguments


def judge(name, log, status, work, sequences, reference):
    """Counts the testbench's own checks and one more for the results against the reference."""
    found = SUMMARY.findall(log)
    if status != 0 or not found:
        print("%s: simulation ended without a summary (exit %d)\n%s" % (name, status, log[-2000:]))
        return 0, 1
    passed, failed = int(found[-1][0]), int(found[-1][1])
    if failed:
        print("%s: testbench failures\n%s" % (name, log[-2000:]))
    out_path = os.path.join(work, "out.txt")
    if not os.path.exists(out_path):
        print("%s: no results" % name)
        return passed, failed + 1
    with open(out_path) as handle:
        rows = handle.read().splitlines()
    if len(rows) != len(sequences):
        print("%s: %d result rows for %d sequences" % (name, len(rows), len(sequences)))
        return passed, failed + 1
    wrong = 0
    for index, ((filter_code, values), row) in enumerate(zip(sequences, rows)):
        actual = np.array(row.split(), dtype=np.int64)
        reference_row = expected(reference, filter_code, values)
        if actual.shape != reference_row.shape or np.any(actual != reference_row):
            if not wrong:
                bad = np.flatnonzero(actual != reference_row) if actual.shape == reference_row.shape \
                    else [0]
                print("%s: sequence %d (%s, length %d) differs at %d: %s, reference %s" % (
                    name, index, "9/7" if filter_code == FILTER_97 else "5/3", values.size,
                    bad[0], actual[bad[0]] if actual.size else "none", reference_row[bad[0]]))
            wrong += 1
    if wrong:
        print("%s: %d of %d sequences differ" % (name, wrong, len(sequences)))
        return passed, failed + 1
    return passed + 1, failed


def run_case(name, binary, build_dir, reference, count):
    work, sequences, arguments = prepare(name, build_dir, count)
    result = subprocess.run([binary] + arguments +
                            ["+verilator+coverage+file+" + os.path.join(work, "coverage.dat")],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(log)
    return judge(name, log, result.returncode, work, sequences, reference)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", "dwt_lift"))
    parser.add_argument("--reference", default=REFERENCE)
    parser.add_argument("--sequences", type=int, default=400)
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--prepare", action="store_true",
                        help="write the stimulus of one case and print its plusargs")
    parser.add_argument("--check", metavar="LOG",
                        help="judge one case run elsewhere from its log")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()

    reference = load_reference(os.path.abspath(args.reference))
    for name in ("lift53_int", "lift97_int"):
        if not hasattr(reference, name):
            print("the reference model has no %s" % name)
            print("0 passed, 1 failed")
            return 1
    build_dir = os.path.abspath(args.build)
    if (args.prepare or args.check) and len(args.case) != 1:
        parser.error("--prepare and --check take one --case")
    if args.prepare:
        arguments = prepare(args.case[0], build_dir, args.sequences)[2]
        print(" ".join(arguments))
        return 0
    if args.check:
        seed, gap, magnitude = CASES[args.case[0]]
        work = os.path.join(build_dir, "lift", args.case[0])
        sequences = make_sequences(seed, magnitude, args.sequences)
        log = open(args.check).read() if os.path.exists(args.check) else ""
        passed, failed = judge(args.case[0], log, 0, work, sequences, reference)
        print("%d passed, %d failed" % (passed, failed))
        return 1 if failed else 0
    binary = build(build_dir, args.verilator)
    if binary is None:
        print("build failed")
        print("0 passed, 1 failed")
        return 1
    if args.build_only:
        return 0
    total_passed = total_failed = 0
    for name in args.case or sorted(CASES):
        passed, failed = run_case(name, binary, build_dir, reference, args.sequences)
        print("%-10s %3d passed, %d failed" % (name, passed, failed))
        total_passed += passed
        total_failed += failed
    print("%d passed, %d failed" % (total_passed, total_failed))
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
