#!/usr/bin/env python3
"""Builds the transform stage testbench, runs its cases and compares with the reference model."""
import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
REFERENCE = os.path.join(ROOT, "dv", "model", "dwt_ref.py")
FILE_LISTS = {
    "spectral": os.path.join("dv", "dwt_spectral", "tb.f"),
    "cross": os.path.join("dv", "dwt_cross", "tb.f"),
}
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.M)


# Odd stripes take other_bands; filters cycle per stripe ("5" is 5/3, "9" is 9/7).
# flip names the spectral store (column, tail or both) whose words around the stripe boundary
# take two flipped Hamming bits.
Case = collections.namedtuple("Case", "name level bands stripes stall gap seed aborted after filters "
                                      "other_bands flip")


def case(name, level, bands, stripes, stall, gap, seed, aborted=-1, after=0, filters="5",
         other_bands=None, flip="none"):
    return Case(name, level, bands, stripes, stall, gap, seed, aborted, after, filters,
                bands if other_bands is None else other_bands, flip)


def cases(stage, scope):
    table = []
    for level in (1, 2, 3):
        table.append(case("l%d_b16_full" % level, level, 16, 2, 0, 0, 10 + level))
        table.append(case("l%d_b16_random" % level, level, 16, 2, 30, 20, 20 + level))
        table.append(case("l%d_b256_full" % level, level, 256, 1, 0, 0, 30 + level))
        table.append(case("l%d_b256_random" % level, level, 256, 1, 30, 20, 40 + level))
    table.append(case("l2_b16_abort", 2, 16, 3, 20, 10, 52, 1, 20000))
    table.append(case("l3_b32_abort_early", 3, 32, 3, 0, 0, 53, 1, 100))
    for level in (1, 2, 3):
        table.append(case("l%d_b16_97_full" % level, level, 16, 2, 0, 0, 60 + level, filters="9"))
        table.append(case("l%d_b16_97_random" % level, level, 16, 2, 30, 20, 70 + level,
                          filters="9"))
        table.append(case("l%d_b256_97_full" % level, level, 256, 1, 0, 0, 80 + level,
                          filters="9"))
        table.append(case("l%d_b256_97_random" % level, level, 256, 1, 30, 20, 90 + level,
                          filters="9"))
        table.append(case("l%d_mixed_full" % level, level, 32, 3, 0, 0, 100 + level,
                          filters="95", other_bands=16))
        table.append(case("l%d_mixed_random" % level, level, 32, 3, 30, 20, 110 + level,
                          filters="95", other_bands=16))
    table.append(case("l2_b16_97_abort", 2, 16, 3, 20, 10, 122, 1, 20000, filters="9"))
    table.append(case("l3_b32_97_abort_early", 3, 32, 3, 0, 0, 123, 1, 100, filters="95"))
    if stage == "spectral":
        for level in (1, 2, 3):
            table.append(case("l%d_ecc_column" % level, level, 16, 2, 0, 0, 130 + level,
                              filters="59", flip="column"))
            table.append(case("l%d_ecc_tail" % level, level, 16, 2, 0, 0, 140 + level,
                              filters="95", flip="tail"))
            table.append(case("l%d_ecc_both" % level, level, 16, 2, 0, 0, 150 + level,
                              filters="9", flip="both"))
    if scope == "quick":
        table = [row for row in table if row.bands != 256]
    return table


def stripe_bands(row, stripe):
    return row.other_bands if stripe % 2 else row.bands


def stripe_filter(row, stripe):
    return "97" if row.filters[stripe % len(row.filters)] == "9" else "53"


def flat_list(path, package, seen=None):
    """Expands nested file lists, so that a patched package can stand in for the shared one."""
    seen = seen if seen is not None else set()
    items = []
    with open(os.path.join(ROOT, path)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            items += flat_list(words[index + 1], package, seen)
            index += 2
            continue
        if word.endswith("lmj_pkg.sv") and package:
            word = package
        if word not in seen:
            seen.add(word)
            items.append(word)
        index += 1
    return items


def build(stage, level, build_dir, package, verilator, jobs):
    target = os.path.join(build_dir, "obj_%s_l%d" % (stage, level))
    os.makedirs(target, exist_ok=True)
    files = flat_list(FILE_LISTS[stage], package)
    command = [verilator, "--binary", "--assert", "--timing", "--coverage-line", "-O2", "-Wno-lint", "-Wno-style",
               "-Wno-fatal", "--top-module", "tb", "-DLMJ_TB_LEVEL=%d" % level,
               "-j", str(jobs), "-Mdir", target, "-o", "Vtb", "-CFLAGS", "-O1"] + files
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-3000:] + result.stderr[-3000:])
        return None
    return os.path.join(target, "Vtb")


def reference(stage, row, work):
    for stripe in range(row.stripes):
        stimulus = os.path.join(work, "in_%d.txt" % stripe)
        expected = os.path.join(work, "ref_%d.txt" % stripe)
        common = [sys.executable, REFERENCE, "--bands", str(stripe_bands(row, stripe)),
                  "--level", str(row.level), "--filter", stripe_filter(row, stripe)]
        subprocess.run(common + ["--gen", str(1000 * row.seed + stripe), "--out", stimulus],
                       check=True)
        subprocess.run(common + ["--stage", stage, "--in", stimulus, "--out", expected], check=True)
        if stripe_filter(row, stripe) == "97":
            subprocess.run(common + ["--stage", stage, "--in", stimulus, "--float", "--out",
                                     os.path.join(work, "float_%d.txt" % stripe)], check=True)
            bound = subprocess.run(common + ["--stage", stage, "--in", stimulus, "--tolerance"],
                                   check=True, capture_output=True, text=True).stdout
            with open(os.path.join(work, "bound_%d.txt" % stripe), "w") as handle:
                handle.write(bound)


def read_array(path, kind=np.int64):
    with open(path) as handle:
        header = handle.readline().split()
        body = np.array(handle.read().split(), dtype=kind)
    return [int(v) for v in header], body


def compare(row, work):
    """Checks every stripe's collected array against the reference output.

    A 9/7 stripe is also checked against the floating-point lifting, within the bound that the
    reference computes for the stage and its input.
    """
    name = row.name
    passed = failed = 0
    for stripe in range(row.stripes):
        if stripe == row.aborted:
            continue
        expected_path = os.path.join(work, "ref_%d.txt" % stripe)
        actual_path = os.path.join(work, "out_%d.txt" % stripe)
        if not os.path.exists(expected_path) or not os.path.exists(actual_path):
            print("%s: stripe %d missing %s" % (name, stripe, expected_path
                                                if not os.path.exists(expected_path)
                                                else actual_path))
            failed += 1
            continue
        expected_shape, expected = read_array(expected_path)
        actual_shape, actual = read_array(actual_path)
        if expected_shape != actual_shape or expected.size != actual.size:
            print("%s: stripe %d shape %s, reference %s" % (name, stripe, actual_shape,
                                                            expected_shape))
            failed += 1
            continue
        wrong = np.flatnonzero(expected != actual)
        if wrong.size:
            lines, band_lines, pixels = expected_shape
            first = int(wrong[0])
            print("%s: stripe %d has %d wrong coefficients, first at line %d band %d pixel %d"
                  " (%d, reference %d)" % (name, stripe, wrong.size, first // (band_lines * pixels),
                                           (first // pixels) % band_lines, first % pixels,
                                           actual[first], expected[first]))
            failed += 1
        else:
            passed += 1
        if stripe_filter(row, stripe) != "97" or wrong.size:
            continue
        float_path = os.path.join(work, "float_%d.txt" % stripe)
        bound_path = os.path.join(work, "bound_%d.txt" % stripe)
        if not os.path.exists(float_path) or not os.path.exists(bound_path):
            print("%s: stripe %d has no floating-point reference" % (name, stripe))
            failed += 1
            continue
        _, exact = read_array(float_path, np.float64)
        bound = float(open(bound_path).read())
        deviation = float(np.abs(actual - exact).max())
        if deviation <= bound:
            passed += 1
        else:
            print("%s: stripe %d differs from the floating-point lifting by %.3f, bound %.3f"
                  % (name, stripe, deviation, bound))
            failed += 1
    return passed, failed


def case_arguments(row):
    return ["+bands=%d" % row.bands, "+other_bands=%d" % row.other_bands,
            "+filters=%s" % row.filters, "+stripes=%d" % row.stripes, "+seed=%d" % row.seed,
            "+stall=%d" % row.stall, "+gap=%d" % row.gap, "+abort_stripe=%d" % row.aborted,
            "+abort_after=%d" % row.after, "+flip=%s" % row.flip]


def run_case(stage, row, binary, build_dir, prepare_only=False):
    name = row.name
    work = os.path.join(build_dir, stage, name)
    os.makedirs(work, exist_ok=True)
    for old in os.listdir(work):
        if old.startswith("out_"):
            os.remove(os.path.join(work, old))
    start = time.time()
    reference(stage, row, work)
    if prepare_only:
        return name, 0, 0, "prepared", 0.0
    arguments = case_arguments(row) + [
        "+dir=%s" % work, "+verilator+coverage+file+%s" % os.path.join(work, "coverage.dat")]
    result = subprocess.run([binary] + arguments, capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(log)
    found = SUMMARY.findall(log)
    if result.returncode != 0 or not found:
        sim_passed, sim_failed = 0, 1
        print("%s: simulation ended without a summary (exit %d)\n%s" % (name, result.returncode,
                                                                       log[-2000:]))
    else:
        sim_passed, sim_failed = int(found[-1][0]), int(found[-1][1])
        if sim_failed:
            print("%s: testbench failures\n%s" % (name, log[-2000:]))
    compared_passed, compared_failed = compare(row, work)
    return (name, sim_passed + compared_passed, sim_failed + compared_failed, "",
            time.time() - start)


def check_only(stage, table, build_dir, log_path):
    total_passed = total_failed = 0
    log = open(log_path).read() if os.path.exists(log_path) else ""
    found = SUMMARY.findall(log)
    if found:
        total_passed += int(found[-1][0])
        total_failed += int(found[-1][1])
    else:
        print("%s: no summary line" % log_path)
        total_failed += 1
    for row in table:
        passed, failed = compare(row, os.path.join(build_dir, stage, row.name))
        total_passed += passed
        total_failed += failed
    print("%d passed, %d failed" % (total_passed, total_failed))
    return 1 if total_failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stage", choices=sorted(FILE_LISTS), required=True)
    parser.add_argument("--build", default=os.path.join("build", "dwt"))
    parser.add_argument("--package", default="", help="stand-in for rtl/lmj_pkg.sv")
    parser.add_argument("--scope", choices=("quick", "full"), default="full")
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--prepare", action="store_true",
                        help="write stimulus and reference files only")
    parser.add_argument("--build-only", action="store_true", help="build the testbench of each level and stop")
    parser.add_argument("--check", metavar="LOG",
                        help="judge a simulation run elsewhere from its log and output files")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build)
    table = cases(args.stage, args.scope)
    if args.case:
        table = [row for row in table if row.name in args.case]
    if args.prepare:
        # prints each case's plusargs, for a run in another simulator
        for row in table:
            run_case(args.stage, row, None, build_dir, prepare_only=True)
            print(" ".join(case_arguments(row)))
        return 0
    if args.check:
        return check_only(args.stage, table, build_dir, args.check)

    levels = sorted({row.level for row in table})
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(levels)) as pool:
        futures = {level: pool.submit(build, args.stage, level, build_dir, args.package,
                                      args.verilator, max(1, args.jobs // len(levels)))
                   for level in levels}
        for level, future in futures.items():
            binaries[level] = future.result()
    if args.build_only:
        return 0 if all(binaries.values()) else 1

    total_passed = total_failed = 0
    runnable = []
    for row in table:
        if binaries[row.level] is None:
            print("%s: build failed" % row.name)
            total_failed += 1
        else:
            runnable.append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        futures = [pool.submit(run_case, args.stage, row, binaries[row.level], build_dir)
                   for row in runnable]
        for future in futures:
            name, passed, failed, note, seconds = future.result()
            print("%-22s %3d passed, %d failed  %.1f s" % (name, passed, failed, seconds))
            total_passed += passed
            total_failed += failed
    print("%d passed, %d failed" % (total_passed, total_failed))
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
