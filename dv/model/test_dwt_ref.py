#!/usr/bin/env python3
"""Self-test of dwt_ref.py against a scalar transcription of the lifting equations."""
import os
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dwt_ref  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print("FAIL %s %s" % (name, detail))


def floor_div(a, b):
    # python's // already floors, spelled out to keep the scalar path plain
    return a // b


def scalar_lift(seq):
    count = len(seq)
    half = count // 2

    def x(i):
        if i >= count:
            i = 2 * (count - 1) - i
        return seq[i]

    high = [x(2 * i + 1) - floor_div(x(2 * i) + x(2 * i + 2), 2) for i in range(half)]

    def h(i):
        return high[0] if i < 0 else high[i]

    low = [x(2 * i) + floor_div(h(i - 1) + h(i) + 2, 4) for i in range(half)]
    return low + high


def scalar_level(data, level):
    lines, bands, pixels = data.shape
    width = dwt_ref.segment_bands(level)
    out = [[[int(data[y, b, p]) for p in range(pixels)] for b in range(bands)] for y in range(lines)]
    for y in range(lines):
        for p in range(pixels):
            for k in range(bands // width):
                seq = scalar_lift([out[y][k * width + s][p] for s in range(width)])
                for s in range(width):
                    out[y][k * width + s][p] = seq[s]
    for y in range(lines):
        for b in range(bands):
            out[y][b] = scalar_lift(out[y][b])
    for b in range(bands):
        for p in range(pixels):
            seq = scalar_lift([out[y][b][p] for y in range(lines)])
            for y in range(lines):
                out[y][b][p] = seq[y]
    return np.array(out, dtype=np.int64)


def test_known_vector():
    # worked by hand from the lifting equations
    seq = [10, 20, 30, 40]
    # H0 = 20 - floor(40/2) = 0, H1 = 40 - floor((30+30)/2) = 10
    # L0 = 10 + floor((0+0+2)/4) = 10, L1 = 30 + floor((0+10+2)/4) = 33
    got = list(dwt_ref.lift53_int(np.array(seq)))
    check("known_vector", got == [10, 33, 0, 10], str(got))
    seq = [-3, 4, -5, 6, -7, 8]
    got = list(dwt_ref.lift53_int(np.array(seq)))
    check("negative_vector", got == scalar_lift(seq), "%s vs %s" % (got, scalar_lift(seq)))


def test_scalar_match(rng):
    for length in (2, 4, 8, 16, 32, 64):
        for _ in range(20):
            seq = [int(v) for v in rng.integers(-(1 << 20), 1 << 20, size=length)]
            got = [int(v) for v in dwt_ref.lift53_int(np.array(seq))]
            check("scalar_1d_%d" % length, got == scalar_lift(seq))


def test_levels(rng):
    # small band count keeps the scalar path fast enough
    bands = 16
    for level in (1, 2, 3):
        data = dwt_ref.generate(bands, level, 100 + level)
        check("shape_%d" % level, data.shape == dwt_ref.level_shape(bands, level))
        want = scalar_level(data, level)
        got = dwt_ref.transform_level(data, level)
        check("level_%d" % level, np.array_equal(got, want))
        step = dwt_ref.stage_along(
            dwt_ref.stage_cross(dwt_ref.stage_spectral(data, level), level), level)
        check("stages_%d" % level, np.array_equal(step, got))


def test_segments():
    # spectral lifting must not cross a segment edge
    data = np.zeros(dwt_ref.level_shape(32, 1), dtype=np.int64)
    data[:, 16:, :] = 1000
    out = dwt_ref.stage_spectral(data, 1)
    check("segment_edge_low", np.all(out[:, :16, :] == 0))
    check("segment_edge_high", np.all(out[:, 16:24, :] == 1000) and np.all(out[:, 24:, :] == 0))


def test_reconstruction(rng):
    for bands in (16, 48):
        data = dwt_ref.generate(bands, 1, 7 + bands)
        full = dwt_ref.transform_all(data)
        check("inverse_%d" % bands, np.array_equal(dwt_ref.inverse_all(full), data))


def test_range():
    # alternating extremes drive the high-pass outputs
    shape = dwt_ref.level_shape(16, 1)
    worst = 0
    lines, bands, pixels = np.indices(shape)
    for pattern in range(8):
        sign = (-1) ** (((pattern >> 0) & 1) * lines + ((pattern >> 1) & 1) * bands
                        + ((pattern >> 2) & 1) * pixels)
        data = np.where(sign > 0, dwt_ref.SAMPLE_MAX, dwt_ref.SAMPLE_MIN).astype(np.int64)
        worst = max(worst, int(np.abs(dwt_ref.transform_all(data)).max()))
    check("range_24_bits", worst < (1 << 23), str(worst))
    check("range_below_documented", worst <= 170368, str(worst))


def test_float(rng):
    data = dwt_ref.generate(16, 1, 3)
    exact = dwt_ref.transform_level(data, 1)
    approx = dwt_ref.transform_level(data, 1, dwt_ref.lift53_float)
    check("float_close", np.abs(approx - exact).max() < 8.0, str(np.abs(approx - exact).max()))


def test_command_line():
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "dwt_ref.py")
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "in.txt")
        for level, stage in ((1, "all"), (2, "spectral"), (3, "level")):
            result = subprocess.run([sys.executable, script, "--bands", "32", "--level", str(level),
                                     "--gen", "5", "--out", source])
            check("cli_gen_%d" % level, result.returncode == 0)
            target = os.path.join(work, "out.txt")
            result = subprocess.run([sys.executable, script, "--bands", "32", "--level", str(level),
                                     "--stage", stage, "--in", source, "--out", target])
            check("cli_run_%d" % level, result.returncode == 0)
            data = dwt_ref.read_text(source, dwt_ref.level_shape(32, level))
            if level == 1:
                check("cli_gen_range", data.min() >= -8192 and data.max() <= 8191)
            out = dwt_ref.read_text(target, data.shape)
            check("cli_result_%d" % level,
                  np.array_equal(out, dwt_ref.run_stage(data, level, stage)))
        result = subprocess.run([sys.executable, script, "--bands", "32", "--level", "2",
                                 "--stage", "all", "--in", source, "--out", target],
                                stderr=subprocess.DEVNULL)
        check("cli_wrong_shape", result.returncode != 0)


def main():
    rng = np.random.default_rng(2024)
    test_known_vector()
    test_scalar_match(rng)
    test_levels(rng)
    test_segments()
    test_reconstruction(rng)
    test_range()
    test_float(rng)
    test_command_line()
    print("%d passed, %d failed" % (results["passed"], results["failed"]))
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
