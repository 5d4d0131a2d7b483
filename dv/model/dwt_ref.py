#!/usr/bin/env python3
"""Integer 5/3 stripe transform in Mallat order, the reference for the transform stages."""
import argparse
import sys

import numpy as np

STRIPE_LINES = 32
STRIP_PIXELS = 512
SEGMENT_BANDS = 16
LEVELS = 3
SAMPLE_MIN = -8192
SAMPLE_MAX = 8191
STAGES = ("spectral", "cross", "along", "level", "all")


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
    """The same lifting in float64 without rounding, for the 9/7 work."""
    x = np.asarray(x, dtype=np.float64)
    even = x[..., 0::2]
    odd = x[..., 1::2]
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    high = odd - 0.5 * (even + even_next)
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    low = even + 0.25 * (high_prev + high)
    return np.concatenate([low, high], axis=-1)


def lift_axis(data, axis, lift):
    moved = np.moveaxis(data, axis, -1)
    return np.moveaxis(lift(moved), -1, axis)


# stages of one level

def stage_spectral(data, level, lift=lift53_int):
    lines, bands, pixels = data.shape
    width = segment_bands(level)
    if bands % width:
        raise ValueError("%d bands is not a whole number of segments" % bands)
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


def inverse_level(data, level):
    lines, bands, pixels = data.shape
    width = segment_bands(level)
    data = lift_axis(data, 0, unlift53_int)
    data = lift_axis(data, 2, unlift53_int)
    segments = data.reshape(lines, bands // width, width, pixels)
    return lift_axis(segments, 2, unlift53_int).reshape(lines, bands, pixels)


def inverse_all(data, first_level=1, last_level=LEVELS):
    data = np.array(data, dtype=np.int64)
    if first_level < last_level:
        index = lll_index(data.shape, first_level)
        data[index] = inverse_all(data[index], first_level + 1, last_level)
    return inverse_level(data, first_level)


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

def generate(bands, level, seed):
    """Random input of a level's shape. Levels 2 and 3 get the LLL of a random stripe."""
    rng = np.random.default_rng(seed)
    stripe = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size=level_shape(bands, 1), dtype=np.int64)
    data = stripe
    for below in range(1, level):
        data = transform_level(data, below)[lll_index(data.shape, below)]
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
    return np.array([int(v) for v in values], dtype=np.int64).reshape(lines, bands, pixels)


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
    parser = argparse.ArgumentParser(description="5/3 stripe transform reference")
    parser.add_argument("--bands", type=int, required=True)
    parser.add_argument("--level", type=int, default=1, choices=(1, 2, 3))
    parser.add_argument("--stage", choices=STAGES)
    parser.add_argument("--in", dest="in_path")
    parser.add_argument("--out", dest="out_path", required=True)
    parser.add_argument("--gen", type=int, metavar="SEED")
    parser.add_argument("--float", dest="use_float", action="store_true",
                        help="float64 lifting without rounding")
    args = parser.parse_args(argv)

    if args.bands % SEGMENT_BANDS or not SEGMENT_BANDS <= args.bands <= 256:
        parser.error("bands must be a multiple of 16 from 16 to 256")
    shape = level_shape(args.bands, args.level)

    if args.gen is not None:
        write_text(args.out_path, generate(args.bands, args.level, args.gen))
        return 0

    if args.stage is None or args.in_path is None:
        parser.error("--stage and --in are needed unless --gen is given")
    data = read_text(args.in_path, shape)
    lift = lift53_float if args.use_float else lift53_int
    out = run_stage(data, args.level, args.stage, lift)
    write_text(args.out_path, out, as_float=args.use_float)
    return 0


if __name__ == "__main__":
    sys.exit(main())
