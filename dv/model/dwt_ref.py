#!/usr/bin/env python3
"""Stripe transform in Mallat order, 5/3 and 9/7, the reference for the transform stages."""
import argparse
import functools
import sys

import numpy as np

STRIPE_LINES = 32
STRIP_PIXELS = 512
SEGMENT_BANDS = 16
LEVELS = 3
SAMPLE_MIN = -8192
SAMPLE_MAX = 8191
STAGES = ("spectral", "cross", "along", "level", "all")
FILTERS = ("53", "97")

# 9/7 constants in units of 2^-14
CA = -25987
CB = -868
CG = 14466
CD = 7266
CL = 13318
CH = 20155

# level-1 9/7 samples are multiplied by this before the spectral lifting
PRESCALE97 = 3

ALPHA = -1.586134342
BETA = -0.052980119
GAMMA = 0.882911076
DELTA = 0.443506852
K = 1.230174105


def level_shape(bands, level):
    shift = level - 1
    return (STRIPE_LINES >> shift, bands >> shift, STRIP_PIXELS >> shift)


def segment_bands(level):
    return SEGMENT_BANDS >> (level - 1)


# one-dimensional lifting along the last axis

def lift53_int(x):
    x = np.asarray(x, dtype=np.int64)
    count = x.shape[-1]
    if count < 2 or count % 2:
        raise ValueError("lifting needs an even length, got %d" % count)
    even = x[..., 0::2]
    odd = x[..., 1::2]
    # whole-sample symmetric extension: x[N] = x[N-2]
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    high = odd - np.floor_divide(even + even_next, 2)
    # H[-1] = H[0]
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    low = even + np.floor_divide(high_prev + high + 2, 4)
    return np.concatenate([low, high], axis=-1)


def unlift53_int(y):
    y = np.asarray(y, dtype=np.int64)
    half = y.shape[-1] // 2
    low = y[..., :half]
    high = y[..., half:]
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    even = low - np.floor_divide(high_prev + high + 2, 4)
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    odd = high + np.floor_divide(even + even_next, 2)
    x = np.empty(y.shape, dtype=np.int64)
    x[..., 0::2] = even
    x[..., 1::2] = odd
    return x


def lift53_float(x):
    x = np.asarray(x, dtype=np.float64)
    even = x[..., 0::2]
    odd = x[..., 1::2]
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    high = odd - 0.5 * (even + even_next)
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    low = even + 0.25 * (high_prev + high)
    return np.concatenate([low, high], axis=-1)


def split_even(x):
    count = x.shape[-1]
    if count < 2 or count % 2:
        raise ValueError("lifting needs an even length, got %d" % count)
    return x[..., 0::2], x[..., 1::2]


def next_of(v):
    # v[i+1] with v[N/2] = v[N/2-1]
    return np.concatenate([v[..., 1:], v[..., -1:]], axis=-1)


def prev_of(v):
    # v[i-1] with v[-1] = v[0]
    return np.concatenate([v[..., :1], v[..., :-1]], axis=-1)


def round14(v):
    return (v + 8192) >> 14


def lift97_int(x):
    even, odd = split_even(np.asarray(x, dtype=np.int64))
    d1 = odd + round14(CA * (even + next_of(even)))
    s1 = even + round14(CB * (prev_of(d1) + d1))
    d2 = d1 + round14(CG * (s1 + next_of(s1)))
    s2 = s1 + round14(CD * (prev_of(d2) + d2))
    return np.concatenate([round14(CL * s2), round14(CH * d2)], axis=-1)


def lift97_float(x):
    even, odd = split_even(np.asarray(x, dtype=np.float64))
    d1 = odd + ALPHA * (even + next_of(even))
    s1 = even + BETA * (prev_of(d1) + d1)
    d2 = d1 + GAMMA * (s1 + next_of(s1))
    s2 = s1 + DELTA * (prev_of(d2) + d2)
    return np.concatenate([s2 / K, K * d2], axis=-1)


def unlift97_float(y):
    y = np.asarray(y, dtype=np.float64)
    half = y.shape[-1] // 2
    s2 = y[..., :half] * K
    d2 = y[..., half:] / K
    s1 = s2 - DELTA * (prev_of(d2) + d2)
    d1 = d2 - GAMMA * (s1 + next_of(s1))
    even = s1 - BETA * (prev_of(d1) + d1)
    odd = d1 - ALPHA * (even + next_of(even))
    x = np.empty(y.shape, dtype=np.float64)
    x[..., 0::2] = even
    x[..., 1::2] = odd
    return x


def lift97_quantized(x):
    """Float 9/7 with the fixed-point constants and no rounding, for the error bound."""
    even, odd = split_even(np.asarray(x, dtype=np.float64))
    scale = 1.0 / 16384
    d1 = odd + CA * scale * (even + next_of(even))
    s1 = even + CB * scale * (prev_of(d1) + d1)
    d2 = d1 + CG * scale * (s1 + next_of(s1))
    s2 = s1 + CD * scale * (prev_of(d2) + d2)
    return np.concatenate([CL * scale * s2, CH * scale * d2], axis=-1)


@functools.lru_cache(maxsize=None)
def pass_terms(count):
    """Error terms of one integer 9/7 pass against the float pass, per output.

    The integer pass is the quantized-constant pass plus a rounding error of at most 1/2 at every
    step. Returns the error per unit of input peak, the carried rounding error and the magnitude
    matrix of the float pass, which carries an input error to the outputs.
    """
    eye = np.eye(count)
    exact = lift97_float(eye)
    constants = np.abs(lift97_quantized(eye) - exact).sum(axis=0)

    scale = 1.0 / 16384
    half = np.full(count // 2, 0.5)
    d1 = half
    s1 = half + abs(CB) * scale * (prev_of(d1) + d1)
    d2 = d1 + half + abs(CG) * scale * (s1 + next_of(s1))
    s2 = s1 + half + abs(CD) * scale * (prev_of(d2) + d2)
    rounding = np.concatenate([half + abs(CL) * scale * s2, half + abs(CH) * scale * d2])
    return constants, rounding, np.abs(exact)


def bound_lift(peak):
    def lift(bound):
        count = bound.shape[-1]
        constants, rounding, carry = pass_terms(count)
        # a stacked matmul on a strided view is far slower than one flat product
        carried = (np.ascontiguousarray(bound).reshape(-1, count) @ carry).reshape(bound.shape)
        return constants * peak + rounding + carried
    return lift


def tolerance97_map(data, level, stage, bound=None):
    """Per-output bound on |integer 9/7 - float 9/7| for a stage run on integer data.

    bound is the error the input already carries, zero for exact input.
    """
    data = np.asarray(data, dtype=np.int64)
    bound = np.zeros(data.shape) if bound is None else np.array(bound, dtype=np.float64)
    if stage == "all":
        bound = tolerance97_map(data, level, "level", bound)
        if level < LEVELS:
            index = lll_index(data.shape, level)
            inner = transform_level(data, level, lift97_int)[index]
            bound[index] = tolerance97_map(inner, level + 1, "all", bound[index])
        return bound

    names = ("spectral", "cross", "along") if stage == "level" else (stage,)
    for name in names:
        gain = PRESCALE97 if (name == "spectral" and level == 1) else 1
        bound = run_stage(gain * bound, level, name, bound_lift(gain * int(np.abs(data).max())))
        data = run_stage(data, level, name, lift97_int)
    return bound


def tolerance97(data, level, stage):
    return float(tolerance97_map(data, level, stage).max())


LIFTS = {
    ("53", False): lift53_int,
    ("53", True): lift53_float,
    ("97", False): lift97_int,
    ("97", True): lift97_float,
}

def lifting(filter_name="53", use_float=False):
    return LIFTS[(filter_name, use_float)]


def is97(lift):
    return lift in (lift97_int, lift97_float, unlift97_float)


def lift_axis(data, axis, lift):
    moved = np.moveaxis(data, axis, -1)
    return np.moveaxis(lift(moved), -1, axis)


# stages of one level

def stage_spectral(data, level, lift=lift53_int):
    lines, bands, pixels = data.shape
    width = segment_bands(level)
    if bands % width:
        raise ValueError("%d bands is not a whole number of segments" % bands)
    if level == 1 and is97(lift):
        data = PRESCALE97 * data
    segments = data.reshape(lines, bands // width, width, pixels)
    return lift_axis(segments, 2, lift).reshape(lines, bands, pixels)


def stage_cross(data, level, lift=lift53_int):
    return lift_axis(data, 2, lift)


def stage_along(data, level, lift=lift53_int):
    return lift_axis(data, 0, lift)


def transform_level(data, level, lift=lift53_int):
    data = stage_spectral(data, level, lift)
    data = stage_cross(data, level, lift)
    return stage_along(data, level, lift)


def lll_index(shape, level):
    """Index arrays that pick the LLL part of a level's output, in next-level order."""
    lines, bands, pixels = shape
    width = segment_bands(level)
    band_list = [k * width + s for k in range(bands // width) for s in range(width // 2)]
    return np.ix_(np.arange(lines // 2), np.array(band_list), np.arange(pixels // 2))


def transform_all(data, first_level=1, last_level=LEVELS, lift=lift53_int):
    out = transform_level(data, first_level, lift)
    if first_level < last_level:
        index = lll_index(out.shape, first_level)
        out[index] = transform_all(out[index], first_level + 1, last_level, lift)
    return out


def inverse_level(data, level, unlift=unlift53_int):
    lines, bands, pixels = data.shape
    width = segment_bands(level)
    data = lift_axis(data, 0, unlift)
    data = lift_axis(data, 2, unlift)
    segments = data.reshape(lines, bands // width, width, pixels)
    data = lift_axis(segments, 2, unlift).reshape(lines, bands, pixels)
    if level == 1 and is97(unlift):
        data = data / PRESCALE97
    return data


def inverse_all(data, first_level=1, last_level=LEVELS, unlift=unlift53_int):
    # the 9/7 inverse is float only, and its results must not be truncated on assignment
    dtype = np.int64 if unlift is unlift53_int else np.float64
    data = np.array(data, dtype=dtype)
    if first_level < last_level:
        index = lll_index(data.shape, first_level)
        data[index] = inverse_all(data[index], first_level + 1, last_level, unlift)
    return inverse_level(data, first_level, unlift)


def run_stage(data, level, stage, lift=lift53_int):
    if stage == "spectral":
        return stage_spectral(data, level, lift)
    if stage == "cross":
        return stage_cross(data, level, lift)
    if stage == "along":
        return stage_along(data, level, lift)
    if stage == "level":
        return transform_level(data, level, lift)
    if stage == "all":
        return transform_all(data, level, LEVELS, lift)
    raise ValueError("unknown stage %s" % stage)


# test inputs

def generate(bands, level, seed, lift=lift53_int):
    """Random input of a level's shape. Levels 2 and 3 get the LLL of a random stripe."""
    rng = np.random.default_rng(seed)
    stripe = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size=level_shape(bands, 1), dtype=np.int64)
    data = stripe
    for below in range(1, level):
        data = transform_level(data, below, lift)[lll_index(data.shape, below)]
    return data


# text files

def read_text(path, shape=None):
    with open(path) as handle:
        tokens = handle.read().split()
    if len(tokens) < 3:
        raise ValueError("%s: missing the shape line" % path)
    lines, bands, pixels = (int(t) for t in tokens[:3])
    if shape is not None and (lines, bands, pixels) != tuple(shape):
        raise ValueError("%s: shape %s, expected %s" % (path, (lines, bands, pixels), tuple(shape)))
    values = tokens[3:]
    if len(values) != lines * bands * pixels:
        raise ValueError("%s: %d values, expected %d" % (path, len(values), lines * bands * pixels))
    return np.array(values, dtype=np.int64).reshape(lines, bands, pixels)


def write_text(path, data, as_float=False):
    lines, bands, pixels = data.shape
    rows = ["%d %d %d" % (lines, bands, pixels)]
    flat = data.reshape(lines * bands, pixels)
    for row in flat:
        if as_float:
            rows.append(" ".join(repr(float(v)) for v in row))
        else:
            rows.append(" ".join(str(int(v)) for v in row))
    text = "\n".join(rows) + "\n"
    if path == "-":
        sys.stdout.write(text)
    else:
        with open(path, "w") as handle:
            handle.write(text)


def main(argv=None):
    parser = argparse.ArgumentParser(description="5/3 and 9/7 stripe transform reference")
    parser.add_argument("--bands", type=int, required=True)
    parser.add_argument("--level", type=int, default=1, choices=(1, 2, 3))
    parser.add_argument("--stage", choices=STAGES)
    parser.add_argument("--in", dest="in_path")
    parser.add_argument("--out", dest="out_path")
    parser.add_argument("--gen", type=int, metavar="SEED")
    parser.add_argument("--filter", choices=FILTERS, default="53")
    parser.add_argument("--float", dest="use_float", action="store_true",
                        help="float64 lifting without rounding")
    parser.add_argument("--tolerance", action="store_true",
                        help="print the bound on integer minus float 9/7 for the stage and input")
    args = parser.parse_args(argv)

    if args.bands % SEGMENT_BANDS or not SEGMENT_BANDS <= args.bands <= 256:
        parser.error("bands must be a multiple of 16 from 16 to 256")
    shape = level_shape(args.bands, args.level)

    if args.out_path is None and not args.tolerance:
        parser.error("--out is needed unless --tolerance is given")

    if args.gen is not None:
        lift = lifting(args.filter)
        write_text(args.out_path, generate(args.bands, args.level, args.gen, lift))
        return 0

    if args.stage is None or args.in_path is None:
        parser.error("--stage and --in are needed unless --gen is given")
    data = read_text(args.in_path, shape)
    if args.tolerance:
        if args.filter != "97":
            parser.error("--tolerance applies to the 9/7 filter")
        print("%.6f" % tolerance97(data, args.level, args.stage))
        return 0

    lift = lifting(args.filter, args.use_float)
    out = run_stage(data, args.level, args.stage, lift)
    write_text(args.out_path, out, as_float=args.use_float)
    return 0


if __name__ == "__main__":
    sys.exit(main())
