#!/usr/bin/env python3
"""Self-test of dwt_ref.py against scalar transcriptions of the lifting equations."""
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


def round14(v):
    return (v + 8192) // 16384


def scalar_lift97(seq):
    count = len(seq)
    half = count // 2

    def x(i):
        return seq[2 * (count - 1) - i] if i >= count else seq[i]

    d1 = [x(2 * i + 1) + round14(dwt_ref.CA * (x(2 * i) + x(2 * i + 2))) for i in range(half)]
    s1 = [x(2 * i) + round14(dwt_ref.CB * (d1[max(i - 1, 0)] + d1[i])) for i in range(half)]
    d2 = [d1[i] + round14(dwt_ref.CG * (s1[i] + s1[min(i + 1, half - 1)])) for i in range(half)]
    s2 = [s1[i] + round14(dwt_ref.CD * (d2[max(i - 1, 0)] + d2[i])) for i in range(half)]
    return [round14(dwt_ref.CL * v) for v in s2] + [round14(dwt_ref.CH * v) for v in d2]


def scalar_level(data, level, scalar_lift=scalar_lift, gain=1):
    lines, bands, pixels = data.shape
    width = dwt_ref.segment_bands(level)
    out = [[[gain * int(data[y, b, p]) for p in range(pixels)] for b in range(bands)] for y in range(lines)]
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


def test_known_vector97():
    # constant 100: D1 = 100 + r(-25987*200) = -217, S1 = 100 + r(-868*-434) = 123,
    # D2 = -217 + r(14466*246) = 0, S2 = 123, L = r(13318*123) = 100, H = 0
    got = [int(v) for v in dwt_ref.lift97_int(np.full(8, 100))]
    check("known_vector97", got == [100] * 4 + [0] * 4, str(got))
    seq = [-3, 4, -5, 6, -7, 8, 900, -900]
    got = [int(v) for v in dwt_ref.lift97_int(np.array(seq))]
    check("negative_vector97", got == scalar_lift97(seq), "%s vs %s" % (got, scalar_lift97(seq)))


def test_scalar_match97(rng):
    for length in (2, 4, 8, 16, 32, 64, 128):
        for _ in range(20):
            seq = [int(v) for v in rng.integers(-(1 << 18), 1 << 18, size=length)]
            got = [int(v) for v in dwt_ref.lift97_int(np.array(seq))]
            check("scalar97_1d_%d" % length, got == scalar_lift97(seq))


def test_levels97():
    bands = 16
    for level in (1, 2, 3):
        data = dwt_ref.generate(bands, level, 200 + level, dwt_ref.lift97_int)
        # level-1 samples are tripled ahead of the 9/7 spectral lifting
        want = scalar_level(data, level, scalar_lift97, 3 if level == 1 else 1)
        got = dwt_ref.transform_level(data, level, dwt_ref.lift97_int)
        check("level97_%d" % level, np.array_equal(got, want))


def test_gains97():
    flat = dwt_ref.lift97_float(np.full(16, 1000.0))
    check("dc_gain97", np.abs(flat[:8] - 1000).max() < 1e-3 and np.abs(flat[8:]).max() < 1e-3)
    alternating = dwt_ref.lift97_float(np.array([1000.0, -1000.0] * 8))
    check("nyquist_gain97", np.abs(alternating[:8]).max() < 1e-3
          and np.abs(np.abs(alternating[8:]) - 2000).max() < 1e-3)


def test_reconstruction97():
    for bands in (16, 48):
        data = dwt_ref.generate(bands, 1, 31 + bands)
        full = dwt_ref.transform_all(data, lift=dwt_ref.lift97_float)
        back = dwt_ref.inverse_all(full, unlift=dwt_ref.unlift97_float)
        error = np.abs(back - data).max()
        check("inverse97_%d" % bands, error < 1e-6, str(error))
        level = dwt_ref.inverse_level(dwt_ref.transform_level(data, 1, dwt_ref.lift97_float), 1,
                                      dwt_ref.unlift97_float)
        check("inverse97_level_%d" % bands, np.abs(level - data).max() < 1e-6)


def test_integer_vs_float97():
    # a single pass stays within 6 of the float pass; the constants' share of the error grows with
    # the input, which the level-1 gain of 3 makes up to three times the sample range
    for level in (1, 2, 3):
        data = dwt_ref.generate(32, level, 300 + level, dwt_ref.lift97_int)
        for stage in dwt_ref.STAGES:
            exact = dwt_ref.run_stage(data, level, stage, dwt_ref.lift97_int)
            approx = dwt_ref.run_stage(data, level, stage, dwt_ref.lift97_float)
            error = np.abs(exact - approx)
            bound = dwt_ref.tolerance97_map(data, level, stage)
            check("bound97_%d_%s" % (level, stage), np.all(error <= bound),
                  "%.3f over %.3f" % ((error - bound).max(), bound.max()))
            if stage in ("spectral", "cross", "along"):
                check("pass97_%d_%s" % (level, stage), error.max() <= 6.0, "%.3f" % error.max())
                check("pass_bound97_%d_%s" % (level, stage), bound.max() <= 6.0, "%.3f" % bound.max())

    # extremes drive the high-pass outputs hardest
    shape = dwt_ref.level_shape(16, 1)
    lines, bands, pixels = np.indices(shape)
    for pattern in range(1, 8):
        sign = (-1) ** (((pattern >> 0) & 1) * lines + ((pattern >> 1) & 1) * bands
                        + ((pattern >> 2) & 1) * pixels)
        data = np.where(sign > 0, dwt_ref.SAMPLE_MAX, dwt_ref.SAMPLE_MIN).astype(np.int64)
        exact = dwt_ref.transform_all(data, lift=dwt_ref.lift97_int)
        approx = dwt_ref.transform_all(data, lift=dwt_ref.lift97_float)
        bound = dwt_ref.tolerance97_map(data, 1, "all")
        check("extreme97_%d" % pattern, np.all(np.abs(exact - approx) <= bound))


def test_bound_tracks_faults():
    # the bound must be tight enough to see a truncating rounding in one step
    data = dwt_ref.generate(16, 1, 9, dwt_ref.lift97_int)
    saved = dwt_ref.round14
    try:
        dwt_ref.round14 = lambda v: v >> 14
        faulty = dwt_ref.run_stage(data, 1, "cross", dwt_ref.lift97_int)
    finally:
        dwt_ref.round14 = saved
    approx = dwt_ref.run_stage(data, 1, "cross", dwt_ref.lift97_float)
    bound = dwt_ref.tolerance97_map(data, 1, "cross")
    check("bound97_sees_truncation", np.any(np.abs(faulty - approx) > bound))


def level_rows(length, lift):
    """Equivalent 1-D filters of the low and high outputs of every level, one column per output."""
    rows = {}
    signal = np.eye(length)
    for level in range(1, dwt_ref.LEVELS + 1):
        size = signal.shape[1]
        out = lift(signal)
        rows[(level, 0)] = out[:, :size // 2]
        rows[(level, 1)] = out[:, size // 2:]
        signal = out[:, :size // 2]
    return rows


def worst_case(lift, lengths, gain=1):
    """Largest output magnitude from the L1 norms of the three axes' equivalent filters, and where.

    gain is the factor on the samples ahead of the first lifting step.
    """
    axes = [level_rows(length, lift) for length in lengths]
    best = (0.0, None)
    for level in range(1, dwt_ref.LEVELS + 1):
        for tau in range(1 if level < dwt_ref.LEVELS else 0, 8):
            halves = ((tau >> 2) & 1, (tau >> 1) & 1, tau & 1)
            norm = 1.0
            for rows, half in zip(axes, halves):
                norm *= np.abs(rows[(level, half)]).sum(axis=0).max()
            best = max(best, (gain * 8192 * norm, (level, tau)))
    return best


def extreme_input(lift, where):
    """Full-scale samples with the signs of the worst coefficient's equivalent filter."""
    level, tau = where
    halves = ((tau >> 2) & 1, (tau >> 1) & 1, tau & 1)
    columns = []
    for length, half in zip((16, 512, 32), halves):
        rows = level_rows(length, lift)[(level, half)]
        columns.append(rows[:, np.abs(rows).sum(axis=0).argmax()])
    weights = np.einsum("a,s,c->asc", columns[2], columns[0], columns[1])
    return np.where(weights > 0, dwt_ref.SAMPLE_MAX, dwt_ref.SAMPLE_MIN).astype(np.int64)


# the largest coefficient magnitudes that the algorithm chapter states
BOUND53 = 170368
BOUND97 = 444657
ROUNDING97 = 3394
INSIDE97 = 1 << 20
MAGNITUDE_MAX = 524287


def test_range97():
    # long axes give the interior filters, the way the 5/3 figure of 170,368 was found
    interior53, _ = worst_case(dwt_ref.lift53_float, (1024, 1024, 1024))
    check("range53_interior", abs(interior53 - BOUND53) < 1e-6, "%.3f" % interior53)
    gain = dwt_ref.PRESCALE97
    interior97, where97 = worst_case(dwt_ref.lift97_float, (1024, 1024, 1024), gain)
    edges97, edge_where = worst_case(dwt_ref.lift97_float, (16, 512, 32), gain)
    print("9/7 worst case: %.1f with interior filters (level %d type %d), %.1f with the stripe's edges"
          % (interior97, where97[0], where97[1], edges97))
    check("range97_interior", abs(interior97 - BOUND97) < 1.0, "%.1f" % interior97)
    check("range97_edges", edges97 <= interior97, "%.1f" % edges97)

    # the sign pattern of the worst coefficient, run through the integer transform
    data = extreme_input(dwt_ref.lift97_float, edge_where)
    reached = int(np.abs(dwt_ref.transform_all(data, lift=dwt_ref.lift97_int)).max())
    bound = dwt_ref.tolerance97(data, 1, "all")
    print("9/7 extreme input reaches %d in the integer transform" % reached)
    check("range97_reached", edges97 * 8191 / 8192 - bound <= reached <= edges97 + bound,
          "%d against %.1f" % (reached, edges97))

    check("range97_below_19_bits", BOUND97 + ROUNDING97 < MAGNITUDE_MAX)


def steps97(x):
    """Every value of a float 9/7 pass: D1, S1, D2, S2, then L and H."""
    even, odd = x[..., 0::2], x[..., 1::2]

    def after(v):
        return np.concatenate([v[..., 1:], v[..., -1:]], axis=-1)

    def before(v):
        return np.concatenate([v[..., :1], v[..., :-1]], axis=-1)

    d1 = odd + dwt_ref.ALPHA * (even + after(even))
    s1 = even + dwt_ref.BETA * (before(d1) + d1)
    d2 = d1 + dwt_ref.GAMMA * (s1 + after(s1))
    s2 = s1 + dwt_ref.DELTA * (before(d2) + d2)
    return (d1, s1, d2, s2, s2 / dwt_ref.K, dwt_ref.K * d2)


# per level and axis: largest input, largest value inside the pass, largest output
RANGE97 = {
    (1, "spectral"): (24576, 102538, 63781),
    (1, "cross"): (63781, 266112, 165529),
    (1, "along"): (165529, 690630, 429590),
    (2, "spectral"): (64637, 226911, 122931),
    (2, "cross"): (122931, 431557, 233799),
    (2, "along"): (233799, 820767, 444657),
    (3, "spectral"): (58183, 200371, 111383),
    (3, "cross"): (111383, 383579, 213225),
    (3, "along"): (213225, 734300, 408185),
}


PASSES = ("spectral", "cross", "along")


def pass_ranges97():
    """Largest magnitude of every value of every pass over all inputs, from the L1 norms of the
    interior equivalent filters: input, D1, S1, D2, S2 and output, per level and axis."""
    length = 1024
    norms = {}
    signal = np.eye(length)
    for level in range(1, dwt_ref.LEVELS + 1):
        values = steps97(signal)
        steps = [np.abs(v).sum(axis=0).max() for v in values]
        norms[level] = [np.abs(signal).sum(axis=0).max()] + steps[:4] + [max(steps[4:])]
        signal = values[4]
    peak = dwt_ref.PRESCALE97 * 8192
    ranges = {}
    for level in range(1, dwt_ref.LEVELS + 1):
        source, output = norms[level][0], norms[level][5]
        for axis, name in enumerate(PASSES):
            done = output ** axis * source ** (2 - axis)
            ranges[(level, name)] = [peak * done * n for n in norms[level]]
    return ranges


def test_intermediates97():
    ranges = pass_ranges97()
    for (level, name), want in RANGE97.items():
        found = ranges[(level, name)]
        summary = (found[0], max(found[1:5]), found[5])
        check("range97_%d_%s" % (level, name), all(abs(a - b) <= 1 for a, b in zip(summary, want)),
              "%s against %s" % (summary, want))
        check("range97_%d_%s_d1" % (level, name), found[1] == max(found[1:5]))

    # Errors of the fixed point against double precision, over every input: the stage bound of
    # the reference, fed with each pass's largest input, and step by step inside each pass.
    unit = 1.0 / 16384
    constants = ((dwt_ref.CA, dwt_ref.ALPHA), (dwt_ref.CB, dwt_ref.BETA),
                 (dwt_ref.CG, dwt_ref.GAMMA), (dwt_ref.CD, dwt_ref.DELTA))
    bound = np.zeros(dwt_ref.level_shape(16, 1))
    final = []
    worst_inside = 0.0
    for level in range(1, dwt_ref.LEVELS + 1):
        for name in PASSES:
            gain = dwt_ref.PRESCALE97 if (level, name) == (1, "spectral") else 1
            bound = gain * bound
            entry = float(bound.max())
            found = ranges[(level, name)]
            peak = found[0] + entry

            # D1 and S1 take the pass input's error, D2 and S2 those of D1 and S1
            errors = []
            for step, (fixed, real) in enumerate(constants):
                own = entry if step < 2 else errors[step - 2]
                other = errors[step - 1] if step else entry
                other_peak = found[step] if step else peak
                errors.append(own + 2 * abs(fixed) * unit * other + 2 * abs(fixed * unit - real) * other_peak + 0.5)
            inside = max(found[1 + step] + errors[step] for step in range(4))
            worst_inside = max(worst_inside, inside)
            bound = dwt_ref.run_stage(bound, level, name, dwt_ref.bound_lift(peak))
        if level < dwt_ref.LEVELS:
            index = dwt_ref.lll_index(bound.shape, level)
            keep = np.ones(bound.shape, dtype=bool)
            keep[index] = False
            final.append(float(bound[keep].max()))
            bound = bound[index]
        else:
            final.append(float(bound.max()))
    rounding = max(final)
    print("9/7 fixed-point error bound over every input: %.1f at the outputs, values inside a pass below %.0f"
          % (rounding, worst_inside))
    check("range97_rounding", rounding <= ROUNDING97, "%.1f" % rounding)
    check("range97_inside", worst_inside < INSIDE97, "%.0f" % worst_inside)


def test_saturation():
    # the worst-case inputs of both bounds reach them closely and stay under the 19-bit magnitude
    for name, lift, exact, gain, limit in (
            ("53", dwt_ref.lift53_int, dwt_ref.lift53_float, 1, BOUND53),
            ("97", dwt_ref.lift97_int, dwt_ref.lift97_float, dwt_ref.PRESCALE97, BOUND97 + ROUNDING97)):
        edges, where = worst_case(exact, (16, 512, 32), gain)
        data = extreme_input(exact, where)
        out = dwt_ref.transform_all(data, lift=lift)
        reached = int(np.abs(out).max())
        print("%s/%s worst-case input reaches %d (level %d type %d), bound %d"
              % (name[0], name[1], reached, where[0], where[1], limit))
        check("saturation%s_bound" % name, reached <= limit, "%d over %d" % (reached, limit))
        check("saturation%s_19_bits" % name, reached <= MAGNITUDE_MAX, str(reached))
        check("saturation%s_tight" % name, reached >= 0.99 * edges, "%d against %.1f" % (reached, edges))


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

        for level, stage in ((2, "cross"), (2, "along"), (3, "all")):
            common = [sys.executable, script, "--bands", "32", "--level", str(level), "--filter", "97"]
            result = subprocess.run(common + ["--gen", "8", "--out", source])
            check("cli97_gen_%d" % level, result.returncode == 0)
            data = dwt_ref.read_text(source, dwt_ref.level_shape(32, level))
            want = dwt_ref.generate(32, level, 8, dwt_ref.lift97_int)
            check("cli97_gen_data_%d" % level, np.array_equal(data, want))
            result = subprocess.run(common + ["--stage", stage, "--in", source, "--out", target])
            check("cli97_run_%d" % level, result.returncode == 0)
            out = dwt_ref.read_text(target, data.shape)
            check("cli97_result_%d" % level,
                  np.array_equal(out, dwt_ref.run_stage(data, level, stage, dwt_ref.lift97_int)))
            result = subprocess.run(common + ["--stage", stage, "--in", source, "--out", target,
                                              "--float"])
            with open(target) as handle:
                values = np.array([float(v) for v in handle.read().split()[3:]])
            approx = dwt_ref.run_stage(data, level, stage, dwt_ref.lift97_float).reshape(-1)
            check("cli97_float_%d" % level, result.returncode == 0 and np.array_equal(values, approx))
            result = subprocess.run(common + ["--stage", stage, "--in", source, "--tolerance"],
                                    capture_output=True, text=True)
            check("cli97_tolerance_%d" % level, result.returncode == 0 and abs(
                float(result.stdout) - dwt_ref.tolerance97(data, level, stage)) < 1e-5, result.stdout)


def main():
    rng = np.random.default_rng(2024)
    test_known_vector()
    test_scalar_match(rng)
    test_levels(rng)
    test_segments()
    test_reconstruction(rng)
    test_range()
    test_float(rng)
    test_known_vector97()
    test_scalar_match97(rng)
    test_levels97()
    test_gains97()
    test_reconstruction97()
    test_integer_vs_float97()
    test_bound_tracks_faults()
    test_range97()
    test_intermediates97()
    test_saturation()
    test_command_line()
    print("%d passed, %d failed" % (results["passed"], results["failed"]))
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
